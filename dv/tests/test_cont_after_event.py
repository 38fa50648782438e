import cocotb

from tb.model import (
    EVENT_FLR, EVENT_HOT_RESET, EVENT_LINK_DOWN, MEMORY_WRITES, REG_CONT_DROPPED,
)
from tb.msg_model import REG_DB_STATUS, REG_PEER_DB_SET, REG_PEER_SPAD, REG_SPAD
from tb.scoreboard import PIECE_READS
from test_cont import (
    bar0, check_dropped, check_record, clear_record, place_offset, reenumerate, start, with_context,
)
from test_cont_races import at_cycle, when
from test_msg import Vectors, enable_doorbells, posted_write_tlp

EVENT_NAMES = {EVENT_LINK_DOWN: "link down", EVENT_HOT_RESET: "hot reset", EVENT_FLR: "FLR"}
PLACE = (0, 2)
RESET_CYCLES = 80
HELD_BYTES = 256  # 64 DW, a header and four payload beats
HOLD_DELAYS = (10, 40, 70)  # cycles from the header take on the held TX to the event
RELEASE_AFTER = 40  # cycles from the event to the release of the held TX
DOORBELL = 5
PIECE_OFFSETS = (4, 9, 15)  # cycles from the first piece on TX A to the event
PAGE = 4096


def scoreboard_problems(env):
    try:
        env.check()
    except AssertionError as error:
        return [str(error)]
    return []


async def recover_and_rearm(env, failed, what):
    env.recover(failed)
    await reenumerate(env, failed)
    await check_dropped(env, failed.peer, what)
    await clear_record(env)
    await env.rearm()


# PEER WRITES BEHIND A WRITE HELD MID-TLP
class HeldPeerWrites:
    """Host X sends a 64-DW window write toward side Y and peer writes behind it. TX Y takes the header of the
    window write and then holds tready low, side X fails, and TX Y is released. Every peer write reached the head
    of its queue once the window write had started, so each must be applied on side Y."""

    def __init__(self, env, near, code, delay, doorbell=False):
        self.env = env
        self.near = near
        self.far = near.peer
        self.code = code
        self.delay = delay
        self.doorbell = doorbell
        kind = "scratchpad and doorbell" if doorbell else "scratchpad"
        self.what = (f"{kind} writes from host {near.name} behind a held window write, {EVENT_NAMES[code]} of "
                     f"side {near.name} {delay} cycles after the header")
        rng = env.rng
        self.spads = rng.sample(range(16), 1 if doorbell else 2)
        self.values = [rng.getrandbits(32) for _ in self.spads]
        self.problems = []

    async def run(self, views):
        env = self.env
        near, far = self.near, self.far
        view = views.get(far.name)
        await env.quiesce()
        far.ctrl.tx_pause(0)
        mark = len(far.ctrl.tx_log)
        stopper = cocotb.start_soon(far.ctrl.hold_tx_after(1, f"{self.what}: the window write"))
        near.host.window_write(PLACE[0], place_offset(PLACE, 0xA_0000 + 0x1000 * self.delay),
                               bytes(env.rng.getrandbits(8) for _ in range(HELD_BYTES)))
        peers = [posted_write_tlp(near, REG_PEER_SPAD + 4 * spad, [value])
                 for spad, value in zip(self.spads, self.values)]
        if self.doorbell:
            peers.append(posted_write_tlp(near, REG_PEER_DB_SET, [1 << DOORBELL]))
        for tlp in peers:
            near.host.send(tlp)
        await stopper
        held = env.cycle
        await at_cycle(env, held + self.delay - 1)
        late = [tlp.summary() for tlp in peers if getattr(tlp, "rx_end", held + self.delay) >= held + self.delay]
        assert not late, f"{self.what}: testbench: {late[0]} not taken on RX {near.name} before the event"
        env.fail({near: self.code})
        await env.cycles(RELEASE_AFTER)
        assert far.ctrl.sink.pause, f"{self.what}: TX {far.name} released before the planned cycle"
        far.ctrl.sink.pause = False
        await env.cycles(RESET_CYCLES - RELEASE_AFTER)
        env.recover(near)
        await env.cycles(200)

        # applied on side Y
        for spad, value in zip(self.spads, self.values):
            seen = (await bar0(far, REG_SPAD + 4 * spad))[0]
            if seen != value:
                self.problems.append(f"{self.what}: SPAD{spad} of side {far.name} reads {seen:#x}, expected {value:#x}")
        if self.doorbell:
            status = (await bar0(far, REG_DB_STATUS))[0]
            if not status >> DOORBELL & 1:
                self.problems.append(f"{self.what}: DB_STATUS of side {far.name} {status:#x}, bit {DOORBELL} clear")
            log = [(cycle, tlp) for cycle, tlp in far.ctrl.tx_log[mark:] if tlp is not None]
            writes = [index for index, (_, tlp) in enumerate(log) if (tlp.fmt, tlp.type) in MEMORY_WRITES
                      and tlp.length == HELD_BYTES // 4]
            vectors = [index for index, (_, tlp) in enumerate(log) if view.vector_of(tlp) == DOORBELL]
            if len(vectors) != 1:
                self.problems.append(f"{self.what}: {len(vectors)} MSI-X write(s) for doorbell {DOORBELL} on TX "
                                     f"{far.name}, expected one")
            elif not writes or vectors[0] < writes[0]:
                self.problems.append(f"{self.what}: MSI-X write for doorbell {DOORBELL} on TX {far.name} ahead of "
                                     f"the window write (TX order {[tlp.summary() for _, tlp in log]})")
            await far.host.bar0_write(REG_DB_STATUS, [1 << DOORBELL])
        dropped = (await bar0(far, REG_CONT_DROPPED))[0]
        if dropped:
            self.problems.append(f"{self.what}: CONT_DROPPED {dropped}, expected 0")
        env.model.cont.settle_dropped(dropped)
        env.scoreboard.settle_dropped()
        await check_record(far, self.code, near.name, self.what)

        await reenumerate(env, near)
        if self.doorbell:
            await enable_doorbells(near, views[near.name], [DOORBELL])
        await env.quiesce()
        await clear_record(env)
        await env.rearm()
        far.ctrl.tx_pause(0.3)
        return self.problems


async def held_peer_sweep(dut, seed, doorbell):
    env = await start(dut, seed, watchdog=900_000)
    problems = []
    views = {}
    if doorbell:
        for side in env.sides:
            views[side.name] = Vectors(side)
            await enable_doorbells(side, views[side.name], [DOORBELL])
    for code in (EVENT_HOT_RESET, EVENT_FLR):
        for index, delay in enumerate(HOLD_DELAYS):
            near = env.a if index % 2 == 0 else env.b
            problems += await HeldPeerWrites(env, near, code, delay, doorbell).run(views)
    problems += scoreboard_problems(env)
    assert not problems, f"{len(problems)} problem(s): " + "; ".join(problems[:8])


@cocotb.test()
@with_context
async def test_peer_spads_behind_held_write_across_event(dut):
    """Host X sends a 64-DW window write toward side Y and then two PEER_SPAD writes. TX Y takes the header of
    the window write and holds tready low, side X gets a hot reset or an FLR 10 to 70 cycles later, and TX Y is
    released: both scratchpads of side Y hold their new values and CONT_DROPPED is 0."""
    await held_peer_sweep(dut, "peer_spads_held_write_porphyry", doorbell=False)


@cocotb.test()
@with_context
async def test_peer_doorbell_behind_held_write_across_event(dut):
    """The same with one PEER_SPAD write and a PEER_DB_SET write behind the window write: the scratchpad holds its
    new value, the doorbell is set, and its MSI-X write leaves TX Y once, after the window write."""
    await held_peer_sweep(dut, "peer_doorbell_held_write_travertine", doorbell=True)


# TLPS NOT YET BEGUN AFTER AN EVENT WITH TX READY
async def piece_round(env, code, offset):
    """Host B reads 4 KB through side A, whose Max_Read_Request_Size is 128, so one-beat pieces leave TX A back
    to back with tready high. Side B fails offset cycles after the first piece. Behind the piece presented at
    the boundary one more may begin, so no piece may be presented after the cycle following the boundary."""
    live, failed = env.a, env.b
    what = f"{EVENT_NAMES[code]} of side B {offset} cycles into a 4 KB read leaving TX A"
    await env.quiesce()
    mark = len(live.ctrl.tx_log)
    handle = failed.host.window_read(PLACE[0], place_offset(PLACE, 0x2_0000 + PAGE * offset), PAGE)

    def first_piece():
        return any(tlp is not None and (tlp.fmt, tlp.type) in PIECE_READS for _, tlp in live.ctrl.tx_log[mark:])

    first = await when(env, first_piece, 4_000, f"{what}: first piece on TX A")
    await at_cycle(env, first + offset - 1)
    event = env.cycle + 1
    env.fail({failed: code})
    await env.cycles(RESET_CYCLES)
    assert handle.aborted or not handle.finished, f"{what}: the read of the failed side was answered"

    pieces = [(getattr(tlp, "offered", cycle), cycle) for cycle, tlp in live.ctrl.tx_log[mark:]
              if tlp is not None and (tlp.fmt, tlp.type) in PIECE_READS]
    taken = {cycle for _, cycle in pieces}
    problems = []
    if not {event - 1, event, event + 1} <= taken:
        problems.append(f"{what}: testbench: pieces not back to back around the event in cycle {event} "
                        f"(taken in {sorted(taken)[:40]})")
    # The change of the input counts from the edge before the one that first samples it, so the event is acted on
    # at edge event + 1. The piece presented there has begun, one more may follow at event + 2, and none later.
    late = [offered for offered, _ in pieces if offered > event + 2]
    if late:
        problems.append(f"{what}: input first sampled at edge {event}, pieces presented at edges {late}, after "
                        f"edge {event + 2}")
    env.log.info("%s: input first sampled at edge %d, pieces presented at edges %s", what, event,
                 [offered for offered, _ in pieces if offered >= event - 2])
    await recover_and_rearm(env, failed, what)
    return problems


@cocotb.test()
@with_context
async def test_pieces_after_requester_event_tx_ready(dut):
    """Side A's Max_Read_Request_Size is 128 and host B reads 4 KB, so pieces leave TX A one a cycle with tready
    high. i_b_link_up falls, i_b_hot_reset rises or i_b_flr rises in cycle X, acted on in X+2: no piece is
    presented after X+3, for every code at three points of the stream."""
    env = await start(dut, "pieces_after_event_chrysoprase", watchdog=900_000, mrrs=(128, 512), tx_pause=0,
                      rx_gaps=0)
    problems = []
    for code in (EVENT_LINK_DOWN, EVENT_HOT_RESET, EVENT_FLR):
        for offset in PIECE_OFFSETS:
            problems += await piece_round(env, code, offset)
    problems += scoreboard_problems(env)
    assert not problems, f"{len(problems)} problem(s): " + "; ".join(problems[:9])
