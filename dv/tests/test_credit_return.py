import cocotb
from cocotb.triggers import RisingEdge

from tb.controller import CREDIT_CLASSES, CREDIT_WIDTH
from tb.model import COMPLETION_TYPES, EVENT_HOT_RESET, EVENT_LINK_DOWN, MEMORY_WRITES
from tb.scoreboard import EVENT_LATENCY, PIECE_READS
from test_cont import (
    PAGE, answer_kind, check_dropped, clear_record, place_offset, reenumerate, segment_base, start, wait_answers,
    with_context,
)

PLACE = (1, 1)  # window 1 segment 1, above 4 GB on both sides
STREAM_OFFSET = 0x10_0000
AFTER_OFFSET = 0x20_0000
LONG_BYTES = 216  # 54 DW, a header and four payload beats
FULL_BYTES = 256
SHORT_BYTES = 64
STREAM_COUNT = 40
AFTER_COUNT = 8
READ_COUNT = 6
TAKEN_FIRST = 3  # TLPs of the class TX takes before it is held
HOLD_CYCLES = 24  # tready stays low this long after the event
ARRIVAL_LIMIT = 4_000
ENUMERATION_LIMIT = 20_000
EVENT_NAMES = {EVENT_LINK_DOWN: "link down", EVENT_HOT_RESET: "hot reset"}
CLASSES = {"write": MEMORY_WRITES, "completion": COMPLETION_TYPES, "piece": PIECE_READS}


# TX HOLD
def port_kind(ctrl):
    """Fmt and Type of the header presented on TX."""
    dword = ctrl.tx_bus.tdata.value.integer & 0xFFFFFFFF
    return dword >> 29 & 0x7, dword >> 24 & 0x1F


def class_taken(ctrl, mark, kinds):
    return sum((tlp.fmt, tlp.type) in kinds for _, tlp in ctrl.tx_log[mark:])


async def hold_on_header(env, side, kinds, what, limit=ARRIVAL_LIMIT):
    """Drop tready of TX at the end of a TLP, then wait for a header of the class kinds presented behind it."""
    ctrl = side.ctrl
    bus = ctrl.tx_bus
    edge = RisingEdge(ctrl.clock)
    ctrl.tx_pause(0)
    await ctrl.hold_tx_after_tlp(what, limit)
    for _ in range(limit):
        await edge
        if bus.tvalid.value.binstr == "1":
            kind = port_kind(ctrl)
            assert kind in kinds and not ctrl.tx_beats, \
                f"{what}: stimulus: TX {side.name} presents header {kind}, not one of the class held"
            return
    raise AssertionError(f"{what}: no header presented on TX {side.name} within {limit} cycles")


def hold_idle(side):
    """Drop tready of an idle TX, so the first TLP and the one chosen behind it wait."""
    ctrl = side.ctrl
    assert ctrl.tx_bus.tvalid.value.binstr != "1", f"TX {side.name} is not idle"
    ctrl.tx_pause(0)
    ctrl.sink.pause = True
    ctrl.tx_bus.tready.value = 0


async def fail_held(env, side, code):
    """Fail side while its TX is held, then release TX once the event has been acted on."""
    env.fail({side: code})
    await env.cycles(EVENT_LATENCY + HOLD_CYCLES)
    side.ctrl.sink.pause = False


def free_credits(side):
    """Credits the link partner of side has advertised beyond those of the TLPs whose headers TX took."""
    ctrl = side.ctrl
    return ", ".join(f"{kind} {(ctrl.limit[kind] - ctrl.consumed[kind]) % (1 << CREDIT_WIDTH[kind])}"
                     for kind in CREDIT_CLASSES if not ctrl.infinite[kind])


async def reenumerate_and_rearm(env, failed, what):
    """Side failed is enumerated again within ENUMERATION_LIMIT, CONT_DROPPED is checked from its peer, the
    record is cleared and both hosts arm."""
    task = cocotb.start_soon(reenumerate(env, failed))
    try:
        await env.wait_for(task.done, ENUMERATION_LIMIT,
                           f"{what}: answers to every configuration request that enumerates side {failed.name} again")
    except AssertionError as error:
        raise AssertionError(f"{error}, with {free_credits(failed)} credits free on TX {failed.name}") from None
    await check_dropped(env, failed.peer, what)
    await clear_record(env)
    await env.rearm()


async def recover(env, failed, what):
    await env.cycles(200)
    env.recover(failed)
    await reenumerate_and_rearm(env, failed, what)


# TRAFFIC
def stream_writes(env, source, count, size, offset):
    """Window writes of size bytes from host source, one page each, paced a few cycles apart."""
    async def run():
        for number in range(count):
            if env.failed[source.peer.name]:
                return
            data = bytes(env.rng.getrandbits(8) for _ in range(size))
            source.host.window_write(PLACE[0], place_offset(PLACE, offset + PAGE * number), data)
            await env.cycles(env.rng.randint(4, 12))
    return cocotb.start_soon(run())


def read_handles(env, source, count, size, offset):
    return [source.host.window_read(PLACE[0], place_offset(PLACE, offset + PAGE * number), size)
            for number in range(count)]


async def writes_arrive(env, source, count, size, what):
    """Host source sends count writes toward its peer after re-arm, and all of them leave on the peer's TX."""
    target = source.peer
    mark = len(target.ctrl.tx_log)
    stream_writes(env, source, count, size, AFTER_OFFSET)
    first = segment_base(source, *PLACE) + AFTER_OFFSET
    addresses = {first + PAGE * number for number in range(count)}

    def arrived():
        return sum((tlp.fmt, tlp.type) in MEMORY_WRITES and tlp.address in addresses
                   for _, tlp in target.ctrl.tx_log[mark:])

    try:
        await env.wait_for(lambda: arrived() >= count, ARRIVAL_LIMIT, f"{what}: writes after re-arm on TX {target.name}")
    except AssertionError:
        pass
    assert arrived() == count, (f"{what}: {arrived()} of {count} writes from host {source.name} left on TX "
                                f"{target.name} within {ARRIVAL_LIMIT} cycles of re-arm, with {free_credits(target)} credits free"
                                f"{env.first_errors()}")


async def reads_complete(env, source, count, size, what):
    """Host source sends count reads through its window after re-arm, and every one gets the far data."""
    handles = read_handles(env, source, count, size, AFTER_OFFSET)
    far = source.peer
    try:
        await wait_answers(env, handles, ARRIVAL_LIMIT, f"{what}: reads after re-arm")
    except AssertionError:
        pass
    done = [handle for handle in handles if handle.finished]
    assert len(done) == count, (f"{what}: {len(done)} of {count} reads of host {source.name} answered within "
                                f"{ARRIVAL_LIMIT} cycles of re-arm, with {free_credits(source)} credits free on TX "
                                f"{source.name} and {free_credits(far)} on TX {far.name}{env.first_errors()}")
    kinds = {answer_kind(handle) for handle in handles}
    assert kinds == {"data"}, f"{what}: reads after re-arm answered {kinds}"


async def finish(env):
    await env.quiesce()
    env.check()


# CASES
async def posted_header_round(dut, failed_name, seed):
    """TX Y has one posted header credit, returned a few cycles after each TLP it takes. Host X streams 54-DW
    writes toward Y, and side Y goes through a hot reset while TX Y presents a write header it has not taken."""
    env = await start(dut, seed, watchdog=300_000, tx_pause=0.0, credits={failed_name: {"ph": 1}})
    failed = env.side(failed_name)
    source = failed.peer
    what = f"one posted header credit on TX {failed.name}, hot reset with a write header held"
    mark = len(failed.ctrl.tx_log)
    stream = stream_writes(env, source, STREAM_COUNT, LONG_BYTES, STREAM_OFFSET)
    await env.wait_for(lambda: class_taken(failed.ctrl, mark, MEMORY_WRITES) >= TAKEN_FIRST, ARRIVAL_LIMIT,
                       f"{what}: first writes on TX {failed.name}")
    await hold_on_header(env, failed, MEMORY_WRITES, what)
    await fail_held(env, failed, EVENT_HOT_RESET)
    await stream
    await recover(env, failed, what)
    await writes_arrive(env, source, AFTER_COUNT, SHORT_BYTES, what)
    await finish(env)


async def completion_header_round(dut, failed_name, seed):
    """TX X has one completion header credit. Host X reads through its window, and side X's link goes down while
    TX X presents the header of an answer it has not taken."""
    env = await start(dut, seed, watchdog=300_000, tx_pause=0.0,
                      credits={failed_name: {"cplh": 1, "infinite": False}})
    failed = env.side(failed_name)
    what = f"one completion header credit on TX {failed.name}, link down with an answer header held"
    mark = len(failed.ctrl.tx_log)
    read_handles(env, failed, READ_COUNT, FULL_BYTES, STREAM_OFFSET)
    await env.wait_for(lambda: class_taken(failed.ctrl, mark, COMPLETION_TYPES) >= 2, ARRIVAL_LIMIT,
                       f"{what}: first answers on TX {failed.name}")
    await hold_on_header(env, failed, COMPLETION_TYPES, what)
    await fail_held(env, failed, EVENT_LINK_DOWN)
    await recover(env, failed, what)
    await reads_complete(env, failed, AFTER_COUNT, FULL_BYTES, what)
    await finish(env)


async def piece_header_round(dut, failed_name, seed):
    """TX Y has one non-posted header credit. Host X reads through its window, and side Y goes through a hot
    reset while TX Y presents a piece header it has not taken."""
    env = await start(dut, seed, watchdog=300_000, tx_pause=0.0, credits={failed_name: {"nph": 1}})
    failed = env.side(failed_name)
    source = failed.peer
    what = f"one non-posted header credit on TX {failed.name}, hot reset with a piece header held"
    mark = len(failed.ctrl.tx_log)
    read_handles(env, source, READ_COUNT, FULL_BYTES, STREAM_OFFSET)
    await env.wait_for(lambda: class_taken(failed.ctrl, mark, PIECE_READS) >= 2, ARRIVAL_LIMIT,
                       f"{what}: first pieces on TX {failed.name}")
    await hold_on_header(env, failed, PIECE_READS, what)
    await fail_held(env, failed, EVENT_HOT_RESET)
    await recover(env, failed, what)
    await reads_complete(env, source, AFTER_COUNT, FULL_BYTES, what)
    await finish(env)


@cocotb.test()
@with_context
async def test_posted_header_credit_after_hot_reset_side_a(dut):
    await posted_header_round(dut, "A", "credit_posted_header_garnet")


@cocotb.test()
@with_context
async def test_posted_header_credit_after_hot_reset_side_b(dut):
    await posted_header_round(dut, "B", "credit_posted_header_beryl")


@cocotb.test()
@with_context
async def test_completion_header_credit_after_link_down_side_b(dut):
    await completion_header_round(dut, "B", "credit_completion_header_jade")


@cocotb.test()
@with_context
async def test_completion_header_credit_after_link_down_side_a(dut):
    await completion_header_round(dut, "A", "credit_completion_header_amber")


@cocotb.test()
@with_context
async def test_piece_header_credit_after_hot_reset_side_b(dut):
    await piece_header_round(dut, "B", "credit_piece_header_coral")


@cocotb.test()
@with_context
async def test_piece_header_credit_after_hot_reset_side_a(dut):
    await piece_header_round(dut, "A", "credit_piece_header_pearl")


@cocotb.test()
@with_context
async def test_posted_data_credit_after_hot_reset(dut):
    """Header credits wide and posted data credit for one 256-byte write on TX A. Host B streams 256-byte writes
    toward A, side A goes through a hot reset while TX A presents a write header it has not taken, and after
    re-arm a 16-DW write from host B leaves on TX A."""
    env = await start(dut, "credit_posted_data_topaz", watchdog=300_000, tx_pause=0.0, credits={"A": {"pd": 16}})
    failed, source = env.a, env.b
    what = "posted data credit for one 256-byte write on TX A, hot reset with a write header held"
    mark = len(failed.ctrl.tx_log)
    stream = stream_writes(env, source, STREAM_COUNT, FULL_BYTES, STREAM_OFFSET)
    await env.wait_for(lambda: class_taken(failed.ctrl, mark, MEMORY_WRITES) >= TAKEN_FIRST, ARRIVAL_LIMIT,
                       f"{what}: first writes on TX A")
    await hold_on_header(env, failed, MEMORY_WRITES, what)
    await fail_held(env, failed, EVENT_HOT_RESET)
    await stream
    await recover(env, failed, what)
    await writes_arrive(env, source, 1, SHORT_BYTES, what)
    await finish(env)


@cocotb.test()
@with_context
async def test_reenumeration_after_link_down_with_two_completion_credits(dut):
    """Two completion header credits on TX B. Host B reads through its window while TX B is held, so an answer
    waits on the port with another chosen behind it. Side B's link goes down, and every
    configuration request of the re-enumeration of side B completes."""
    env = await start(dut, "credit_two_completions_onyx", watchdog=300_000, tx_pause=0.0,
                      credits={"B": {"cplh": 2, "infinite": False}})
    failed = env.b
    what = "two completion header credits on TX B, link down with two answers waiting"
    hold_idle(failed)
    served = len(env.a.mem.requests)
    handles = read_handles(env, failed, READ_COUNT, SHORT_BYTES, STREAM_OFFSET)
    await env.wait_for(lambda: sum(job.finished is not None for job in env.a.mem.requests[served:]) >= READ_COUNT,
                       ARRIVAL_LIMIT, f"{what}: far completions of the reads on RX A")
    await env.cycles(100)
    assert not any(handle.finished for handle in handles), f"{what}: stimulus: an answer left while TX B was held"
    assert failed.ctrl.tx_bus.tvalid.value.binstr == "1" and port_kind(failed.ctrl) in COMPLETION_TYPES, \
        f"{what}: stimulus: no answer header waits on TX B"
    await fail_held(env, failed, EVENT_LINK_DOWN)
    await recover(env, failed, what)
    await reads_complete(env, failed, AFTER_COUNT, SHORT_BYTES, what)
    await finish(env)
