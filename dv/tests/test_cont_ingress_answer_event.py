import cocotb

from tb.model import EVENT_FLR, EVENT_HOT_RESET, EVENT_LINK_DOWN, REG_CONT_STATUS, STATUS_CONTAINED
from test_cont import answer_kind, bar0, clear_record, place_offset, reenumerate, with_context
from test_cont_races import at_cycle
from test_cont_rearm import contain_again, contained_start, scoreboard_problems, settle_dropped

EVENT_NAMES = {EVENT_LINK_DOWN: "link down", EVENT_HOT_RESET: "hot reset", EVENT_FLR: "FLR"}
PLACE = (0, 2)
READ_BYTES = 80  # 20 DW, one RX beat
RESET_CYCLES = 80
REARM_LIMIT = 2_000
ANSWER_LIMIT = 2_000


# PLACING A READ ON RX
async def measure_read_lead(env, side):
    """Cycles from the queueing of a one-beat window read to the RX take of its beat."""
    sent = env.cycle + 4
    await at_cycle(env, sent)
    handle = side.host.window_read(PLACE[0], place_offset(PLACE, 0x7_0000), READ_BYTES)
    await env.wait_for(lambda: getattr(handle.request, "rx_end", None) is not None, 400, "window read taken on RX")
    lead = handle.request.rx_end - sent
    await env.wait_for(lambda: handle.finished, ANSWER_LIMIT, "answer of the lead read")
    await env.quiesce()
    return lead


async def place_read(env, side, lead, offset):
    """Queue a window read from host X so that RX X takes its beat in the returned cycle."""
    target = env.cycle + 4 + lead
    await at_cycle(env, target - lead)
    handle = side.host.window_read(PLACE[0], place_offset(PLACE, 0x7_1000 + 0x100 * offset), READ_BYTES)
    return handle, target


# ROUND
async def ingress_answer_round(env, failed, code, offset, lead):
    """The bridge is contained after an FLR of side Y, with nothing armed. Host X sends a 20-DW window read,
    which gets the synthesized response at ingress, RX X takes it in cycle T and side X fails in T + offset.
    After side X is enumerated again and both hosts arm, the bridge must re-arm. Returns the problems and whether
    the bridge re-armed."""
    live = failed.peer
    what = (f"20-DW read from host {failed.name} taken in cycle T, {EVENT_NAMES[code]} of side {failed.name} "
            f"in T+{offset}")
    handle, taken = await place_read(env, failed, lead, offset)
    await at_cycle(env, taken + offset - 1)
    env.fail({failed: code})
    await env.cycles(RESET_CYCLES)
    env.recover(failed)

    problems = []
    seen = getattr(handle.request, "rx_end", None)
    if seen is not None and seen != taken:
        problems.append(f"{what}: testbench placed the read in cycle {seen}, not in cycle {taken}")
    await reenumerate(env, failed)
    await env.quiesce()
    if not handle.finished:
        problems.append(f"{what}: the read is neither answered nor dropped")
    else:
        env.log.info("%s: read %s", what, answer_kind(handle))
    await settle_dropped(env, live)
    await clear_record(env)
    try:
        await env.rearm(limit=REARM_LIMIT)
    except AssertionError:
        status = (await bar0(live, REG_CONT_STATUS))[0]
        problems.append(f"{what}: CONT_STATUS {status:#x} {REARM_LIMIT} cycles after both arm writes, not re-armed")
        return problems, False
    return problems, True


async def ingress_sweep(dut, seed, rounds):
    """Runs (failed side name, event code, offset) rounds from a bridge contained by an FLR of the other side.
    A round that leaves the bridge contained ends the sweep, because only the global reset recovers it."""
    first = rounds[0][0]
    env, other = await contained_start(dut, seed, "B" if first == "A" else "A")
    leads = {side.name: await measure_read_lead(env, side) for side in env.sides}
    env.log.info("one-beat window reads taken on RX %s cycles after they were queued", leads)
    problems = []
    for name, code, offset in rounds:
        failed = env.side(name)
        if other is not failed.peer:
            other = failed.peer
            await contain_again(env, other)
        found, rearmed = await ingress_answer_round(env, failed, code, offset, leads[name])
        problems += found
        if not rearmed:
            break
        await contain_again(env, other)
    problems += scoreboard_problems(env)
    assert not problems, f"{len(problems)} problem(s): " + "; ".join(problems[:8])


@cocotb.test()
@with_context
async def test_hot_reset_of_requester_after_ingress_answer(dut):
    """Host A reads 20 DW while the bridge is contained, so the read is answered at ingress, and i_a_hot_reset
    rises 0 to 12 cycles after RX A takes the read. Whether the answer leaves TX A or is dropped, the flush must
    finish and the bridge must re-arm once side A is enumerated again and both hosts arm."""
    rounds = [("A", EVENT_HOT_RESET, offset) for offset in range(13)]
    await ingress_sweep(dut, "ingress_answer_hot_reset_ochre", rounds)


@cocotb.test()
@with_context
async def test_each_event_of_requester_after_ingress_answer(dut):
    """The same read from host A and from host B, with a link down, hot reset or FLR of the requester side two
    to four cycles after RX takes the read."""
    rounds = [(name, code, offset) for name in "AB" for code in (EVENT_LINK_DOWN, EVENT_HOT_RESET, EVENT_FLR)
              for offset in (2, 3, 4)]
    await ingress_sweep(dut, "ingress_answer_each_event_sienna", rounds)
