import cocotb
from cocotbext.pcie.core.utils import PcieId

from tb.controller import DEFAULT_CREDITS
from tb.model import (
    CONT_ALL_ONES, CONT_ARM, CONT_HAS_HEADER, CONT_VALID, EVENT_FLR, EVENT_HOT_RESET, EVENT_LINK_DOWN, MEMORY_WRITES,
    REG_CONT_CAUSE, REG_CONT_CTRL, REG_CONT_DROPPED, REG_CONT_STATUS, STATUS_ARMED, STATUS_CONTAINED, STATUS_FLUSHED,
    STATUS_IN_RESET,
)
from tb.scoreboard import EVENT_LATENCY
from test_cont import (
    BOUND, answer_kind, bar0, check_dropped, check_record, clear_record, expected_cause, place_offset,
    program_segments, reenumerate, start, wait_answers, with_context,
)
from test_cont_corners import tx_completions
from test_cont_races import at_cycle, header_cycle
from test_msg import posted_write_tlp

OFFSETS = (0, 1, 2, 3, 4, 6)  # cycles from the RX take of the writes to the rise of i_flr
RESET_CYCLES = 80
QUIET_CYCLES = 300  # after re-enumeration, time enough for a re-arm to show in CONT_STATUS
FLUSH_LIMIT = 3_000
PLACE = (0, 2)
PROBE_OFFSET = 0x9_0000
OLD_DROPS = 3  # writes dropped at ingress before the clear of CONT_DROPPED
QUEUED = 4  # writes held at the egress by posted credit when the event comes
ARMED_BITS = STATUS_ARMED["A"] | STATUS_ARMED["B"]


# PLACING WRITES ON RX
async def measure_leads(env):
    """Cycles from the queueing of a two-beat BAR0 write to the RX take of its last beat, per side."""
    sent = env.cycle + 4
    await at_cycle(env, sent)
    writes = {side.name: posted_write_tlp(side, REG_CONT_CTRL, [0]) for side in env.sides}
    for side in env.sides:
        side.host.send(writes[side.name])
    await env.wait_for(lambda: all(getattr(tlp, "rx_end", None) is not None for tlp in writes.values()), 400,
                       "CONT_CTRL writes taken on RX")
    env.leads = {name: tlp.rx_end - sent for name, tlp in writes.items()}
    env.log.info("BAR0 writes taken on RX %s cycles after they were queued", env.leads)
    await env.cycles(20)


async def place_writes(env, writes):
    """Queue the (side, TLP) pairs so that RX takes the last beat of every one in the same cycle, returned."""
    target = env.cycle + 4 + max(env.leads.values())
    for cycle, side, tlp in sorted(((target - env.leads[side.name], side, tlp) for side, tlp in writes),
                                   key=lambda entry: entry[0]):
        await at_cycle(env, cycle)
        side.host.send(tlp)
    return target


def placement(writes, target, failed, offset, what):
    """With i_flr rising in the cycle of the take, the failed side's RX is already held, so its write is cut."""
    seen = [(side.name, getattr(tlp, "rx_end", None)) for side, tlp in writes]
    cut = offset == 0 and failed.name
    if any(cycle != target and not (name == cut and cycle is None) for name, cycle in seen):
        return [f"{what}: testbench placed the writes in cycles {seen}, not all in cycle {target}"]
    return []


async def fail_at(env, failed, taken, offset):
    """i_flr of the failed side rises offset cycles after cycle taken and falls RESET_CYCLES later."""
    await at_cycle(env, taken + offset - 1)
    env.fail({failed: EVENT_FLR})
    await env.cycles(RESET_CYCLES)
    env.recover(failed)


# CONTAINED STATE
async def wait_flushed(env, side, what):
    start_cycle = env.cycle
    while env.cycle - start_cycle < FLUSH_LIMIT:
        status = (await bar0(side, REG_CONT_STATUS))[0]
        if status & STATUS_FLUSHED:
            return status
        await env.cycles(20)
    raise AssertionError(f"{what}: flush not finished {FLUSH_LIMIT} cycles after the event{env.first_errors()}")


async def settle_dropped(env, side):
    value = (await bar0(side, REG_CONT_DROPPED))[0]
    env.model.cont.settle_dropped(value)
    env.scoreboard.settle_dropped()
    return value


async def contain_again(env, failed, clear=True):
    """Back to a contained bridge after an FLR of the failed side, with nothing armed, whatever the round left."""
    await env.rearm()
    env.fail({failed: EVENT_FLR})
    await env.cycles(RESET_CYCLES)
    env.recover(failed)
    await reenumerate(env, failed)
    await env.quiesce()
    await settle_dropped(env, failed.peer)
    if clear:
        await clear_record(env)
    await wait_flushed(env, failed.peer, "contained again")


async def contained_start(dut, seed, failed_name, clear=True, watchdog=900_000):
    env = await start(dut, seed, watchdog=watchdog, tx_pause=0, rx_gaps=0)
    failed = env.a if failed_name == "A" else env.b
    env.fail({failed: EVENT_FLR})
    await env.cycles(RESET_CYCLES)
    env.recover(failed)
    await reenumerate(env, failed)
    await env.quiesce()
    await check_dropped(env, failed.peer, "first FLR")
    if clear:
        await clear_record(env)
    await wait_flushed(env, failed.peer, "first FLR")
    await measure_leads(env)
    return env, failed


def scoreboard_problems(env):
    try:
        env.check()
    except AssertionError as error:
        return [str(error)]
    return []


# ARM WRITES BEFORE AN EVENT
async def arm_round(env, failed, offset):
    """Both hosts write CONT_CTRL.ARM, RX A and RX B take both last beats in cycle T, and i_flr of the failed
    side rises in T + offset. Nobody arms after the event, so the bridge must stay contained with both armed
    bits clear, and window writes of both hosts must be dropped. Returns the problems and whether the bridge
    was left as the rules give."""
    live = failed.peer
    what = f"arm writes taken in cycle T, i_flr of side {failed.name} rising in T+{offset}"
    await wait_flushed(env, live, what)
    writes = [(side, posted_write_tlp(side, REG_CONT_CTRL, [CONT_ARM])) for side in env.sides]
    taken = await place_writes(env, writes)
    await fail_at(env, failed, taken, offset)
    problems = placement(writes, taken, failed, offset, what)
    await reenumerate(env, failed)
    await env.cycles(QUIET_CYCLES)

    clean = True
    for side in env.sides:
        status = (await bar0(side, REG_CONT_STATUS))[0]
        if not status & STATUS_CONTAINED or status & ARMED_BITS:
            problems.append(f"{what}: CONT_STATUS read by host {side.name} {status:#x}, expected contained with "
                            f"bits 2 and 3 (armed) clear")
            clean = False
    cause = (await bar0(live, REG_CONT_CAUSE))[0]
    want = expected_cause(EVENT_FLR, failed.name)
    if cause & ~CONT_HAS_HEADER != want:
        problems.append(f"{what}: CONT_CAUSE {cause:#x}, expected {want:#x} (bit 30 open)")

    before = (await bar0(live, REG_CONT_DROPPED))[0]
    marks = {side.name: len(side.ctrl.tx_log) for side in env.sides}
    for side in env.sides:
        side.host.window_write(PLACE[0], place_offset(PLACE, PROBE_OFFSET + 0x100 * offset), bytes(range(64)))
    await env.quiesce()
    crossed = [f"TX {side.name} cycle {cycle}: {tlp.summary()}" for side in env.sides
               for cycle, tlp in side.ctrl.tx_log[marks[side.name]:]
               if tlp is not None and (tlp.fmt, tlp.type) in MEMORY_WRITES]
    if crossed:
        problems.append(f"{what}: window writes sent after the event crossed the bridge: {crossed[0]}")
        clean = False
    if clean:
        dropped = await settle_dropped(env, live)
        if dropped != before + len(env.sides):
            problems.append(f"{what}: CONT_DROPPED {dropped} after one window write from each host, {before} before")
        await clear_record(env)
    else:
        await contain_again(env, failed)
    return problems


async def arm_sweep(dut, seed, failed_name):
    env, failed = await contained_start(dut, seed, failed_name)
    problems = []
    for offset in OFFSETS:
        problems += await arm_round(env, failed, offset)
    problems += scoreboard_problems(env)
    assert not problems, f"{len(problems)} problem(s): " + "; ".join(problems)


@cocotb.test()
@with_context
async def test_arm_writes_before_flr_of_b(dut):
    """A contained bridge whose flush has finished. Both hosts write ARM, RX A and RX B take both writes in one
    cycle, and i_b_flr rises 0 to 6 cycles later: the bridge stays contained with both armed bits clear after
    side B is enumerated again, and no window write crosses."""
    await arm_sweep(dut, "arm_before_flr_b_heliotrope", "B")


@cocotb.test()
@with_context
async def test_arm_writes_before_flr_of_a(dut):
    """The same with i_a_flr."""
    await arm_sweep(dut, "arm_before_flr_a_verdigris", "A")


# CLEARS OF THE RECORD AND THE COUNT BEFORE AN EVENT
@cocotb.test()
@with_context
async def test_cause_clear_before_flr_keeps_new_record(dut):
    """The record holds an FLR of side B. A host writes 1 to CONT_CAUSE bit 31, RX takes it in cycle T, and
    i_b_flr rises in T+0 to T+6. Whether the clear is applied before the event or lost, CONT_CAUSE must read
    the FLR of side B afterwards, never an empty record. The clear is written by host A and by host B."""
    env, failed = await contained_start(dut, "cause_clear_before_flr_gamboge", "B", clear=False)
    problems = []
    for writer in env.sides:
        for offset in OFFSETS:
            what = f"CONT_CAUSE clear from host {writer.name} taken in cycle T, i_b_flr rising in T+{offset}"
            await wait_flushed(env, env.a, what)
            writes = [(writer, posted_write_tlp(writer, REG_CONT_CAUSE, [CONT_VALID]))]
            taken = await place_writes(env, writes)
            await fail_at(env, failed, taken, offset)
            problems += placement(writes, taken, failed, offset, what)
            await reenumerate(env, failed)
            await env.quiesce()
            want = expected_cause(EVENT_FLR, failed.name)
            seen = {}
            for side in env.sides:
                seen[side.name] = (await bar0(side, REG_CONT_CAUSE))[0]
            wrong = {name: cause for name, cause in seen.items() if cause & ~CONT_HAS_HEADER != want}
            if wrong:
                problems.append(f"{what}: CONT_CAUSE " + ", ".join(f"{cause:#x} read by host {name}"
                                                                   for name, cause in wrong.items())
                                + f", expected {want:#x} (bit 30 open)")
                await contain_again(env, failed, clear=False)
            else:
                await settle_dropped(env, env.a)
    problems += scoreboard_problems(env)
    assert not problems, f"{len(problems)} problem(s): " + "; ".join(problems)


@cocotb.test()
@with_context
async def test_dropped_clear_before_flr_keeps_new_count(dut):
    """CONT_DROPPED holds the writes dropped at ingress while contained. The bridge re-arms, four writes from
    host A wait for posted credit at TX B, a host writes 0 to CONT_DROPPED, RX takes it in cycle T, and i_b_flr
    rises in T+0 to T+6, which drops the four writes. A clear from the live host comes first, so CONT_DROPPED
    reads the four alone. A clear from the failed host may be lost with its receive pipeline, so it may also read
    the four on top of the old count."""
    env, failed = await contained_start(dut, "dropped_clear_before_flr_celadon", "B")
    live = failed.peer
    problems = []
    for writer in env.sides:
        for offset in OFFSETS:
            what = f"CONT_DROPPED clear from host {writer.name} taken in cycle T, i_b_flr rising in T+{offset}"
            await wait_flushed(env, live, what)
            for number in range(OLD_DROPS):
                live.host.window_write(PLACE[0], place_offset(PLACE, PROBE_OFFSET + 0x100 * number), bytes(64))
            await env.quiesce()
            old = await settle_dropped(env, live)
            assert old == OLD_DROPS, f"{what}: CONT_DROPPED {old} after {OLD_DROPS} writes while contained"
            await live.host.bar0_write(REG_CONT_CAUSE, [CONT_VALID])
            await env.rearm()

            failed.ctrl.set_credits(ph=0)
            mark = len(failed.ctrl.tx_log)
            base = PROBE_OFFSET + 0x1000 * (1 + offset)
            queued = [live.host.window_write(PLACE[0], place_offset(PLACE, base + 0x100 * number), bytes(range(64)))
                      for number in range(QUEUED)]
            await env.wait_for(lambda: all(getattr(tlp, "rx_end", None) is not None for tlp in queued), 1_000,
                               f"{what}: writes taken on RX {live.name}")
            await env.cycles(40)
            writes = [(writer, posted_write_tlp(writer, REG_CONT_DROPPED, [0]))]
            taken = await place_writes(env, writes)
            await fail_at(env, failed, taken, offset)
            failed.ctrl.set_credits(ph=DEFAULT_CREDITS["ph"])
            problems += placement(writes, taken, failed, offset, what)
            await reenumerate(env, failed)
            await env.quiesce()

            delivered = sum(1 for _, tlp in failed.ctrl.tx_log[mark:]
                            if tlp is not None and (tlp.fmt, tlp.type) in MEMORY_WRITES)
            dropped = QUEUED - delivered
            value = await settle_dropped(env, live)
            if delivered:
                problems.append(f"{what}: {delivered} write(s) held by credit reached TX {failed.name}")
            # The live side's clear comes first (Ordering). The failed side's may be discarded with its
            # receive pipeline, and then the old count stays.
            allowed = (dropped,) if writer is live else (dropped, old + dropped)
            if value not in allowed:
                problems.append(f"{what}: CONT_DROPPED {value}, expected one of {allowed}")
            cause = (await bar0(live, REG_CONT_CAUSE))[0]
            want = expected_cause(EVENT_FLR, failed.name)
            if cause & ~CONT_HAS_HEADER != want:
                problems.append(f"{what}: CONT_CAUSE {cause:#x}, expected {want:#x} (bit 30 open)")
            await clear_record(env)
    problems += scoreboard_problems(env)
    assert not problems, f"{len(problems)} problem(s): " + "; ".join(problems)


# ANSWER AT INGRESS AND AN EVENT OF ITS REQUESTER
EVENT_NAMES = {EVENT_LINK_DOWN: "link down", EVENT_HOT_RESET: "hot reset", EVENT_FLR: "FLR"}
INGRESS_BYTES = 80  # a 20 DW read, one beat on RX
INGRESS_PLACE = (0, 2)
# Cycles from the RX take of the read to the change of the event input. The answer at ingress is taken on TX
# about 17 cycles after the read, so the later offsets reach answers that have started by the event.
INGRESS_OFFSETS = tuple(range(19))
REPORTED_OFFSET = 3
REARM_LIMIT = 300  # cycles from the RX take of the second arm write to a CONT_STATUS read showing re-armed
CROSS_BYTES = 64
CROSS_LIMIT = 4_000
REARMED_MASK = STATUS_CONTAINED | ARMED_BITS | STATUS_IN_RESET["A"] | STATUS_IN_RESET["B"]


async def measure_read_leads(env):
    """Cycles from the queueing of a one-beat window read to its RX take, per side. The bridge is contained,
    so each read gets its synthesized response at ingress."""
    sent = env.cycle + 4
    await at_cycle(env, sent)
    tlps = {side.name: side.host.read_tlp(side.host.bars[2] + place_offset(INGRESS_PLACE, 0x7_0000), INGRESS_BYTES)
            for side in env.sides}
    handles = [side.host.start_read(tlps[side.name]) for side in env.sides]
    await env.wait_for(lambda: all(getattr(tlp, "rx_cycle", None) is not None for tlp in tlps.values()), 400,
                       "window reads taken on RX")
    env.read_leads = {name: tlp.rx_cycle - sent for name, tlp in tlps.items()}
    await wait_answers(env, handles, CROSS_LIMIT, "reads answered at ingress")
    latency = {side.name: header_cycle(side, handle.completions[0]) - tlps[side.name].rx_cycle
               for side, handle in zip(env.sides, handles) if handle.completions}
    env.log.info("window reads taken on RX %s cycles after they were queued, answers taken on TX %s cycles after "
                 "that", env.read_leads, latency)
    await env.quiesce()


async def arm_both(env):
    """Both hosts write CONT_CTRL.ARM and CONT_STATUS is polled until the bridge is no longer contained. Returns
    the cycles from the RX take of the second write to the read that showed it, or None, and the value read."""
    writes = []
    for side in env.sides:
        tlp = posted_write_tlp(side, REG_CONT_CTRL, [CONT_ARM | (CONT_ALL_ONES if side.state.all_ones else 0)])
        side.host.send(tlp)
        writes.append(tlp)
    await env.wait_for(lambda: all(getattr(tlp, "rx_end", None) is not None for tlp in writes), 400,
                       "arm writes taken on RX")
    armed = max(tlp.rx_end for tlp in writes)
    while True:
        status = (await bar0(env.a, REG_CONT_STATUS))[0]
        if not status & STATUS_CONTAINED:
            env.model.now = env.cycle
            env.model.rearmed()
            env.scoreboard.settle()
            return env.cycle - armed, status
        if env.cycle - armed > REARM_LIMIT:
            return None, status
        await env.cycles(20)


async def cross_both_ways(env, number, what):
    """After re-arm each host writes through window 0 and reads the same bytes back."""
    reads = []
    for side in env.sides:
        data = bytes(env.rng.getrandbits(8) for _ in range(CROSS_BYTES))
        offset = place_offset(INGRESS_PLACE, 0xC_0000 + 0x100 * number)
        side.host.window_write(INGRESS_PLACE[0], offset, data)
        reads.append((side, data, side.host.window_read(INGRESS_PLACE[0], offset, CROSS_BYTES)))
    await wait_answers(env, [handle for _, _, handle in reads], CROSS_LIMIT, f"{what}: reads after re-arm")
    problems = []
    for side, data, handle in reads:
        kind = answer_kind(handle)
        if kind != "data" or bytes(handle.data) != data:
            problems.append(f"{what}: read of host {side.name} after re-arm answered {kind} with "
                            f"{bytes(handle.data[:8]).hex()}..., expected the {CROSS_BYTES} bytes it wrote before it")
    await env.quiesce()
    return problems


async def ingress_round(env, requester, code, offset, number):
    """The bridge is contained after an FLR of the other side, which has been enumerated again. Host X sends a
    20 DW read through a valid segment, RX X takes it at the edge of cycle T and the bridge answers it at ingress.
    The event input of side X changes in cycle T + offset, so the edge after it samples the input and the event
    is acted on in T + offset + 2. The input is released RESET_CYCLES later, side X is enumerated again and both
    hosts arm. Returns the problems and whether the bridge was left contained."""
    live = requester.peer
    what = f"20 DW read of host {requester.name} taken on RX in T, {EVENT_NAMES[code]} of {requester.name} in " \
           f"T+{offset}"
    host = requester.host
    # Each round reads with its own Requester ID, so a dropped answer that the scoreboard keeps by ID and tag is
    # never taken for a later read.
    tlp = host.read_tlp(host.bars[2] + place_offset(INGRESS_PLACE, 0x8_0000 + 0x100 * number), INGRESS_BYTES,
                        requester_id=PcieId(1 + number // 32, number % 32, 0))
    lead = env.read_leads[requester.name]
    taken = env.cycle + 6 + lead
    mark = len(requester.ctrl.tx_log)
    await at_cycle(env, taken - lead)
    handle = host.start_read(tlp)
    await at_cycle(env, taken + offset)
    env.fail({requester: code})
    boundary = env.cycle + 1 + EVENT_LATENCY
    problems = []
    received = getattr(tlp, "rx_cycle", None)
    if received != taken:
        problems.append(f"testbench: {what}: read taken on RX in cycle {received}, not in {taken}")

    await env.cycles(RESET_CYCLES)
    env.recover(requester)
    late = [cycle for cycle, _ in tx_completions(requester, tlp, mark)
            if not env.scoreboard.may_start(requester.name, cycle, boundary)]
    if late:
        problems.append(f"{what}: synthesized answer started on TX {requester.name} in cycle {late[0]}, after the "
                        f"event was acted on in {boundary}")
    await reenumerate(env, requester)
    await env.quiesce()
    try:
        await check_record(live, code, requester.name, what)
        await check_dropped(env, live, what)
    except AssertionError as error:
        problems.append(str(error))
    await clear_record(env)

    # More than BOUND cycles after the event with the streams quiet, no answer is owed and no window TLP is left,
    # so the flush has finished and the bridge re-arms in the cycle both armed bits are set.
    if env.cycle < boundary + BOUND:
        await env.cycles(boundary + BOUND - env.cycle)
    before = (await bar0(live, REG_CONT_STATUS))[0]
    waited, status = await arm_both(env)
    kind = answer_kind(handle) if handle.finished else "none"
    env.log.info("%s: read %s, CONT_STATUS %#x before the arm writes, %#x %s", what, kind, before, status,
                 f"{waited} cycles after them" if waited is not None else "when the poll gave up")
    if waited is None:
        problems.append(f"{what}: CONT_STATUS {status:#x} {REARM_LIMIT} cycles after both arm writes ({before:#x} "
                        f"before them), expected re-armed, bits 0 and 2 to 5 clear")
    elif status & REARMED_MASK:
        problems.append(f"{what}: CONT_STATUS {status:#x} after re-arm, expected bits 0 and 2 to 5 clear")
    else:
        problems += await cross_both_ways(env, number, what)
    errors = env.scoreboard.errors
    if errors:
        problems += [f"{what}: {error}" for error in errors]
        errors.clear()
    return problems, waited is None, kind


async def restart_contained(env, first):
    """Global reset, enumeration and a new FLR of side first, for a bridge that never re-armed."""
    await env.reset()
    settings = env.settings
    await env.enumerate(mps=tuple(settings["mps"][name] for name in "AB"),
                        mrrs=tuple(settings["mrrs"][name] for name in "AB"),
                        ext_tag=tuple(settings["ext_tag"][name] for name in "AB"))
    for side in env.sides:
        await program_segments(env, side)
    await env.quiesce()
    await contain_again(env, first)


async def ingress_sweep(dut, seed, requester_name, rounds, watchdog, both_kinds=False):
    """Rounds of (event code, offset) with host requester_name reading, the other side failing first. With
    both_kinds the rounds must include answers sent before the event and answers dropped."""
    env, first = await contained_start(dut, seed, "B" if requester_name == "A" else "A", watchdog=watchdog)
    requester = first.peer
    await measure_read_leads(env)
    problems = []
    stuck = False
    answered = []
    for number, (code, offset) in enumerate(rounds):
        if number:
            if stuck:
                await restart_contained(env, first)
            else:
                await contain_again(env, first)
        found, stuck, kind = await ingress_round(env, requester, code, offset, number)
        problems += found
        answered.append((offset, kind))
    env.log.info("(offset, answer to the failed host): %s", answered)
    if both_kinds and len({kind == "aborted" for _, kind in answered}) < 2:
        problems.append(f"testbench: the sweep never reached both a round with the answer sent before the event "
                        f"and one without, (offset, answer) {answered}")
    problems += scoreboard_problems(env)
    assert not problems, f"{len(problems)} problem(s): " + "; ".join(problems)


@cocotb.test()
@with_context
async def test_ingress_answer_hot_reset_of_requester(dut):
    """The bridge is contained after an FLR of side B. Host A's 20 DW window read is taken on RX A in cycle T and
    answered at ingress, and i_a_hot_reset rises in T+3. The answer is not sent after the event, and once side A is
    enumerated again and both hosts arm, the bridge re-arms and a write and a read cross both ways."""
    await ingress_sweep(dut, "ingress_answer_hot_reset_saffron", "A", [(EVENT_HOT_RESET, REPORTED_OFFSET)],
                        watchdog=20_000)


@cocotb.test()
@with_context
async def test_ingress_answer_link_down_of_requester(dut):
    """The same with i_a_link_up falling in T+3."""
    await ingress_sweep(dut, "ingress_answer_link_down_cobalt", "A", [(EVENT_LINK_DOWN, REPORTED_OFFSET)],
                        watchdog=20_000)


@cocotb.test()
@with_context
async def test_ingress_answer_flr_of_requester(dut):
    """The same with i_a_flr rising in T+3."""
    await ingress_sweep(dut, "ingress_answer_flr_ochre", "A", [(EVENT_FLR, REPORTED_OFFSET)], watchdog=20_000)


@cocotb.test()
@with_context
async def test_ingress_answer_event_of_requester_b(dut):
    """The roles swapped: contained after an FLR of side A, host B reads and side B gets a hot reset, a link down
    or an FLR in T+3."""
    rounds = [(code, REPORTED_OFFSET) for code in (EVENT_HOT_RESET, EVENT_LINK_DOWN, EVENT_FLR)]
    await ingress_sweep(dut, "ingress_answer_side_b_verdigris", "B", rounds, watchdog=40_000)


@cocotb.test()
@with_context
async def test_ingress_answer_hot_reset_offset_sweep(dut):
    """Host A's read taken in cycle T with i_a_hot_reset rising in T to T+18, one round each. The later rounds
    have the answer started before the event, and the scoreboard judges whether it may be sent."""
    rounds = [(EVENT_HOT_RESET, offset) for offset in INGRESS_OFFSETS]
    await ingress_sweep(dut, "ingress_answer_sweep_gamboge", "A", rounds, watchdog=100_000, both_kinds=True)
