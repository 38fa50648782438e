import cocotb
from cocotbext.pcie.core.utils import PcieId

from tb.model import EVENT_FLR
from test_cont import answer_kind, check_dropped, clear_record, place_offset, reenumerate, start, with_context
from test_cont_races import at_cycle, when

PLACES = ((0, 2), (0, 3), (1, 1))
READS = 3
READ_BYTES = 64
GAP = (0, 2)  # cycles between reads
DELAYS = tuple(range(1, 10))  # cycles from the take of an answer's last beat on TX B to the rise of i_b_flr
ROUNDS_PER_DELAY = 3
TX_PAUSE = 0.5
RESET_CYCLES = 80
ANSWER_LIMIT = 4_000


async def answer_round(env, delay, number):
    """Host B sends three 64-byte reads through its windows, and their answers leave TX B under random tready.
    i_b_flr rises delay cycles after the cycle in which TX B took the last beat of the first or second answer.
    Every read is answered once or not at all, and the scoreboard judges each completion against the model and
    the rules of Containment, Events."""
    host_side, far = env.b, env.a
    leaving = 1 + number % 2
    what = f"round {number}, i_b_flr {delay} cycle(s) after answer {leaving} left TX B"
    rng = env.rng
    # The scoreboard keeps a dropped read by Requester ID and tag, so each round reads with its own ID, and a
    # later request that reuses a tag is not taken for the answer of a dropped read.
    requester = PcieId(1 + number // 32, number % 32, 0)
    handles = []

    async def send():
        for index in range(READS):
            if env.failed[host_side.name]:
                return
            place = rng.choice(PLACES)
            offset = place_offset(place, 0x4_0000 + 0x1000 * (number % 32) + READ_BYTES * index)
            handles.append(host_side.host.window_read(place[0], offset, READ_BYTES, requester_id=requester))
            await env.cycles(rng.randint(*GAP))

    sender = cocotb.start_soon(send())
    left = await when(env, lambda: sum(handle.finished for handle in handles) >= leaving, ANSWER_LIMIT,
                      f"{what}: answer {leaving} on TX B")
    await at_cycle(env, left + delay - 1)
    env.fail({host_side: EVENT_FLR})
    await sender
    await env.cycles(RESET_CYCLES)
    env.recover(host_side)
    await env.wait_for(lambda: all(handle.finished for handle in handles), ANSWER_LIMIT,
                       f"{what}: every read settled")

    problems = []
    for handle in handles:
        kind = answer_kind(handle)
        if kind not in ("data", "aborted"):
            problems.append(f"{what}: {handle.request.summary()} answered {kind}")
    kinds = [answer_kind(handle) for handle in handles]
    env.log.info("%s: %d reads, %d answered", what, len(kinds), kinds.count("data"))
    await reenumerate(env, host_side)
    await check_dropped(env, far, what)
    await clear_record(env)
    await env.rearm()
    return problems


@cocotb.test()
@with_context
async def test_requester_flr_after_answer_left(dut):
    """Host B has three reads answered through side A, their answers leaving TX B under random tready, and i_b_flr
    rises 1 to 9 cycles after the cycle in which TX B took the last beat of one answer, three times for each
    delay. The
    simulation runs with its assertions on, so every assertion must hold, and every read gets exactly the
    answer the model gives."""
    env = await start(dut, "requester_flr_after_answer_tamarind", watchdog=200_000, tx_pause=TX_PAUSE)
    problems = []
    number = 0
    for delay in DELAYS:
        for _ in range(ROUNDS_PER_DELAY):
            problems += await answer_round(env, delay, number)
            number += 1
    try:
        env.check()
    except AssertionError as error:
        problems.append(str(error))
    assert not problems, f"{len(problems)} problem(s): " + "; ".join(problems[:8])
