import cocotb
from cocotbext.pcie.core.tlp import TlpType

from tb.model import (
    CFG_DEVICE_CONTROL, CONT_ALL_ONES, CONT_ARM, CONT_HAS_HEADER, DEVCTL_INITIATE_FLR, ERR_VALID, REG_CNT_SEG_DROP,
    REG_CNT_UNEXP_CPL, REG_CONT_CTRL, REG_CONT_DROPPED, REG_CONT_STATUS, REG_ERR_CAUSE, REG_ID, REG_RID_CTRL,
    REG_STALL_TIMEOUT, STATUS_ARMED, STATUS_CONTAINED, BAR0_ID_VALUE,
)
from tb.memory import Answer
from tb.msg_model import REG_DB_STATUS, REG_PEER_DB_SET, REG_PEER_SPAD, REG_SPAD, SPADS
from tb.scoreboard import EVENT_LATENCY
from tb.tlp_stream import TnbTlp, header_dwords
from test_cont import (
    BOUND, PAGE, SEGMENTS, Traffic, after_rearm_traffic, answer_kind, bar0, check_dropped, check_record, clear_errors,
    clear_record, fail_in_traffic, place_offset, read_record, reenumerate, segment_base, start, wait_answers,
    with_context,
)
from test_msg import Vectors, enable_doorbells, posted_write_tlp, read, settle

CYCLES_PER_US = 575
UNPROGRAMMED = (0, 200)  # window 0 segment never programmed by the tests


# SEVERAL EVENTS
@cocotb.test()
@with_context
async def test_both_sides_fail_in_one_cycle(dut):
    """Links A and B drop in the same cycle under traffic: side A recorded, no read answered, then re-arm."""
    env = await start(dut, "both_fail_onyx", watchdog=400_000)
    flows = [Traffic(env, side, 40, 10) for side in env.sides]
    await env.wait_for(lambda: all(flow.sent >= 10 for flow in flows), 20_000, "traffic on both sides")
    env.fail({env.a: 1, env.b: 1})
    for flow in flows:
        await flow.done()
    await env.cycles(400)
    for flow in flows:
        stranded = [handle for _, handle in flow.handles if not handle.finished]
        assert not stranded, f"side {flow.side.name}: {len(stranded)} reads left waiting"
    env.recover(env.a, env.b)
    for side in env.sides:
        await reenumerate(env, side)
    await check_record(env.b, 1, "A", "both links down")
    await check_dropped(env, env.a, "both links down")
    await clear_record(env)
    await env.rearm()
    await after_rearm_traffic(env, writes=20, reads=6)


@cocotb.test()
@with_context
async def test_second_event_while_contained_keeps_record(dut):
    """Link A drops, side A arms after it returns, then B goes through hot reset: the record keeps A's event,
    the armed bit is cleared and the bridge stays contained until both arm again."""
    env = await start(dut, "second_event_topaz", watchdog=400_000)
    await fail_in_traffic(env, env.a, 1, "first event")
    env.recover(env.a)
    await reenumerate(env, env.a)
    await env.a.host.bar0_write(REG_CONT_CTRL, [CONT_ARM])
    status = (await bar0(env.b, REG_CONT_STATUS))[0]
    assert status & STATUS_ARMED["A"] and status & STATUS_CONTAINED, f"CONT_STATUS {status:#x} after side A armed"
    env.fail({env.b: 2})
    await env.cycles(300)
    status = (await bar0(env.a, REG_CONT_STATUS))[0]
    assert status & STATUS_CONTAINED and not status & STATUS_ARMED["A"], f"CONT_STATUS {status:#x} after the second event"
    await check_record(env.a, 1, "A", "second event")
    env.recover(env.b)
    await reenumerate(env, env.b)
    await check_dropped(env, env.a, "two events")
    await clear_record(env)
    await env.rearm()
    await after_rearm_traffic(env, writes=20, reads=6)


@cocotb.test()
@with_context
async def test_rearm_in_each_order_and_with_one_side_missing(dut):
    """Re-arm with A then B, with B then A, and with only one side armed, when the bridge stays contained."""
    env = await start(dut, "rearm_order_agate", watchdog=400_000)
    for failed, order in ((env.b, ("A", "B")), (env.a, ("B", "A"))):
        what = f"link down of side {failed.name}, arm order {order}"
        env.fail({failed: 1})
        await env.cycles(200)
        env.recover(failed)
        await reenumerate(env, failed)
        lone = env.side(order[0])
        for _ in range(2):  # a second arm write while armed changes nothing
            await lone.host.bar0_write(REG_CONT_CTRL, [CONT_ARM])
        for _ in range(6):
            await env.cycles(400)
            status = (await bar0(failed.peer, REG_CONT_STATUS))[0]
            assert status & STATUS_CONTAINED and status & STATUS_ARMED[lone.name], \
                f"{what}: CONT_STATUS {status:#x} with only side {lone.name} armed"
        await clear_record(env)
        await env.rearm(order=order)
        status = (await bar0(env.a, REG_CONT_STATUS))[0]
        assert not status & 0xF & ~0x2, f"{what}: CONT_STATUS {status:#x} after re-arm"
    await after_rearm_traffic(env, writes=20, reads=6)


@cocotb.test()
@with_context
async def test_window_traffic_while_contained(dut):
    """With the bridge contained and quiet, window writes from the live host are dropped and counted exactly,
    its reads answered at once in both modes, CONT_HDR holds the first, and BAR0 and configuration work."""
    env = await start(dut, "contained_ingress_opal", watchdog=300_000)
    env.fail({env.b: 1})
    await env.cycles(200)
    await env.quiesce()
    await env.a.host.bar0_write(REG_CONT_DROPPED, [0])
    env.model.cont.settle_dropped(0)
    host = env.a.host
    first = host.window_write(0, place_offset((0, 2), 0x100), bytes(range(32)))
    for number in range(1, 5):
        host.window_write(1, place_offset((1, 1), 0x1000 * number), bytes(range(64)))
    ca = [host.window_read(0, place_offset((0, 3), 0x200 * n), 512) for n in range(3)]
    await wait_answers(env, ca, 2_000, "reads while contained, CA mode")
    assert {answer_kind(handle) for handle in ca} == {"CA"}
    await env.a.host.bar0_write(REG_CONT_CTRL, [CONT_ALL_ONES])
    ones = [host.window_read(1, place_offset((1, 1), 0x8000), PAGE)]
    await wait_answers(env, ones, 2_000, "read while contained, all-ones mode")
    assert answer_kind(ones[0]) == "ones" and len(ones[0].completions) == PAGE // 256
    await env.quiesce()
    dropped = (await bar0(env.a, REG_CONT_DROPPED))[0]
    assert dropped == 5, f"CONT_DROPPED {dropped} after five writes while contained"
    cause, header = await read_record(env.a)
    words = header_dwords(first)
    want = words + [0] * (4 - len(words))
    assert cause & CONT_HAS_HEADER and header == want, \
        f"CONT_CAUSE {cause:#x}, CONT_HDR {[hex(w) for w in header]}: expected the first write's header"
    await clear_record(env)
    env.recover(env.b)
    await reenumerate(env, env.b)
    await env.rearm()
    await after_rearm_traffic(env, writes=10, reads=4)


@cocotb.test()
@with_context
async def test_long_writes_while_contained_counted(dut):
    """With the bridge contained and quiet, window writes of two to four payload beats from the live host are
    dropped and each counted once in CONT_DROPPED, and nothing reaches the far side."""
    env = await start(dut, "contained_long_onyx", watchdog=200_000)
    env.fail({env.b: 1})
    await env.cycles(200)
    await env.quiesce()
    await env.a.host.bar0_write(REG_CONT_DROPPED, [0])
    env.model.cont.settle_dropped(0)
    sizes = (128, 256, 192, 256, 68, 256)
    for number, size in enumerate(sizes):
        env.a.host.window_write(0, place_offset((0, 2), 0x1000 * number), bytes(range(256))[:size])
    await env.quiesce()
    dropped = (await bar0(env.a, REG_CONT_DROPPED))[0]
    assert dropped == len(sizes), f"CONT_DROPPED {dropped} after {len(sizes)} writes of 2 to 4 payload beats while contained"
    env.recover(env.b)
    await reenumerate(env, env.b)
    await clear_record(env)
    await env.rearm()
    await after_rearm_traffic(env, writes=10, reads=4)


# FUNCTION LEVEL RESET
def lookalike_payload():
    """256 bytes whose later beats hold a Type 0 configuration write and a BAR0-style memory write header."""
    config = TnbTlp()
    config.fmt_type = TlpType.CFG_WRITE_0
    config.length = 1
    config.first_be = 0xF
    config.address = 0x04
    config.data = bytearray((0x6).to_bytes(4, "little"))
    memory = TnbTlp()
    memory.fmt_type = TlpType.MEM_WRITE
    memory.address = 0xF000_0000 + REG_RID_CTRL
    memory.length = 1
    memory.first_be = 0xF
    memory.data = bytearray(b"\x01\x00\x00\x00")
    payload = bytearray(256)
    for beat, tlp in ((2, config), (3, memory)):
        for index, word in enumerate(header_dwords(tlp)):
            payload[64 * beat + 4 * index:64 * beat + 4 * index + 4] = word.to_bytes(4, "little")
    return bytes(payload)


@cocotb.test()
@with_context
async def test_flr_in_mid_write_discards_rest_of_tlp(dut):
    """FLR of B while RX B holds the header and two payload beats of a 256-byte write whose last beats look like
    a configuration write and a BAR0 write: the rest is discarded through tlast and a read after it answered."""
    env = await start(dut, "flr_lookalike_beryl", watchdog=300_000, rx_gaps=0)
    await clear_errors(env.b)
    await env.cycles(50)
    env.b.ctrl.tx_pause(0)
    bus = env.b.ctrl.rx_bus
    tlp = env.b.host.window_write(0, place_offset((0, 2), 0x9_0000), lookalike_payload())
    await env.wait_for(lambda: env.b.ctrl.rx_current is tlp and env.b.ctrl.rx_beats >= 3, 2_000, "two payload beats")
    env.fail({env.b: 3})
    await env.cycles(100)
    assert bus.tvalid.value == 1, "the controller stopped presenting the write"
    env.recover(env.b)
    await env.wait_for(lambda: getattr(tlp, "rx_end", None) is not None, 500, "the write's last beats taken")
    await reenumerate(env, env.b, segments=False)
    cause = (await bar0(env.b, REG_ERR_CAUSE))[0]
    assert cause == 0, f"ERR_CAUSE {cause:#x}: the rest of the write was parsed"
    rid = (await bar0(env.b, REG_RID_CTRL))[0]
    assert rid == 0, f"RID_CTRL {rid:#x}: a beat of the payload was applied as a BAR0 write"
    await check_record(env.a, 3, "B", "FLR in mid-write")
    await check_dropped(env, env.a, "FLR in mid-write")
    await clear_record(env)
    await env.rearm()
    await env.quiesce()
    env.check()


@cocotb.test()
@with_context
async def test_flr_then_late_completion_for_held_tag(dut):
    """A read from A held at the far completer when B goes through FLR: A gets one synthesized answer, and the
    completion that comes after the FLR is dropped without a log or count."""
    env = await start(dut, "flr_late_cpl_zircon", watchdog=300_000)
    env.b.mem.answer = Answer(hold_after=0)
    handle = env.a.host.window_read(0, place_offset((0, 2), 0x6_0000), 256)
    await env.wait_for(lambda: env.b.mem.jobs, 2_000, "the piece at the far completer")
    request = env.b.mem.jobs[0]
    env.b.mem.answer = Answer()
    event = env.cycle + 1
    env.fail({env.b: 3})
    await wait_answers(env, [handle], BOUND + 200, "read from A")
    assert answer_kind(handle) == "CA" and max(c.offered for c in handle.completions) <= event + BOUND
    await env.cycles(100)
    env.recover(env.b)
    await reenumerate(env, env.b)
    env.b.mem.release(request)
    await env.cycles(300)
    cause = (await bar0(env.b, REG_ERR_CAUSE))[0]
    unexpected = (await bar0(env.b, REG_CNT_UNEXP_CPL))[0]
    assert cause == 0 and unexpected == 0, f"late completion logged: ERR_CAUSE {cause:#x}, CNT_UNEXP_CPL {unexpected}"
    await check_record(env.a, 3, "B", "FLR with a held tag")
    await clear_record(env)
    await env.rearm()
    await after_rearm_traffic(env, writes=10, reads=6)


@cocotb.test()
@with_context
async def test_initiate_flr_completion_first(dut):
    """Host B writes Initiate Function Level Reset: its completion arrives, then B is reset and recorded with code 4."""
    env = await start(dut, "initiate_flr_amber", watchdog=300_000)
    flow = Traffic(env, env.a, 30, 8)
    await env.wait_for(lambda: flow.sent >= 8, 10_000, "traffic from A")
    control = env.b.state.device_control | DEVCTL_INITIATE_FLR
    completion = await env.b.host.cfg_write(CFG_DEVICE_CONTROL, control)
    assert completion.status == 0, f"Initiate FLR write completed with status {completion.status}"
    await flow.done()
    await wait_answers(env, [handle for _, handle in flow.handles], 4_000, "reads from A")
    await env.cycles(100)
    await reenumerate(env, env.b)
    await check_record(env.a, 4, "B", "Initiate FLR")
    await check_dropped(env, env.a, "Initiate FLR")
    await clear_record(env)
    await env.rearm()
    await after_rearm_traffic(env, writes=10, reads=4)


# EGRESS STALL
async def poll_contained(env, side, until, seen):
    """BAR0 reads of CONT_STATUS until cycle until, each kept as (issued, answered, contained)."""
    while env.cycle < until:
        issued = env.cycle
        status = (await bar0(side, REG_CONT_STATUS))[0]
        seen.append((issued, env.cycle, bool(status & STATUS_CONTAINED)))
        await env.cycles(40)


@cocotb.test()
@with_context
async def test_egress_stall_contains_and_live_host_keeps_access(dut):
    """Side B's far credits freeze with its link up after host A's writes and reads: the stall event fires within
    STALL_TIMEOUT plus 1 us of the last header on TX B, A's reads are answered, and A's BAR0 keeps working."""
    env = await start(dut, "stall_garnet", watchdog=500_000)
    microseconds = 4
    await env.b.host.bar0_write(REG_STALL_TIMEOUT, [microseconds])
    await env.quiesce()
    env.b.ctrl.hold_credits()
    env.model.cont.pending = True
    flow = Traffic(env, env.a, 60, 12, gap=(4, 10))
    await flow.task
    last_header = lambda: max((cycle for cycle, _ in env.b.ctrl.tx_log), default=0)
    await env.wait_for(lambda: env.a.ctrl.rx_idle() and env.cycle - last_header() > 200, 4_000,
                       "RX A drained and TX B quiet")

    # The event cycle is not visible at the ports, so A stays quiet while it may come and the model takes
    # it at the earliest cycle. Everything from before it may start up to the latest cycle.
    stalled_from = last_header()
    earliest = stalled_from + microseconds * CYCLES_PER_US
    latest = earliest + CYCLES_PER_US
    assert env.cycle < earliest - 400, f"TX B quiet from cycle {stalled_from}, too late to place the stall event"
    seen = []
    poller = cocotb.start_soon(poll_contained(env, env.a, latest + 400, seen))
    await env.cycles(earliest - env.cycle)
    env.stall_event(env.b, latest)
    env.model.cont.pending = True
    await env.cycles(latest - env.cycle + 1)
    env.model.cont.pending = False
    await poller
    early = [answered for _, answered, contained in seen if contained and answered < earliest]
    missed = [issued for issued, _, contained in seen if not contained and issued > latest]
    assert any(contained for _, _, contained in seen), "no containment while TX B was stalled"
    assert not early, f"stall event seen by cycle {early[0]}, before STALL_TIMEOUT ran from cycle {stalled_from}"
    assert not missed, f"no stall event yet for a read sent in cycle {missed[0]}, latest {latest}"

    late_flow = Traffic(env, env.a, 20, 8, gap=(4, 10))
    await late_flow.task
    handles = [handle for _, handle in flow.handles]
    await wait_answers(env, handles, 3 * BOUND, "reads from A sent before the event")
    slow = [handle for handle in handles if max(c.offered for c in handle.completions) > latest + BOUND]
    assert not slow, f"{len(slow)} read(s) of side A answered more than {BOUND} cycles after the stall event"
    await wait_answers(env, [handle for _, handle in late_flow.handles], 3 * BOUND, "reads from A while contained")
    kinds = {answer_kind(handle) for _, handle in late_flow.handles}
    assert kinds <= {"CA"}, f"reads of side A while contained answered {kinds}, expected CA"
    assert (await bar0(env.a, REG_ID))[0] == BAR0_ID_VALUE, "BAR0 of the live side unreadable after the stall"
    await check_record(env.a, 5, "B", "egress stall")
    env.b.ctrl.release_credits()
    await env.cycles(200)
    await reenumerate(env, env.b)
    await check_dropped(env, env.a, "egress stall")
    await clear_record(env)
    await env.rearm()
    await after_rearm_traffic(env, writes=10, reads=4)



# PEER WRITES BEHIND A WRITE HELD ON TX
HELD_PLACE = (0, 2)
HELD_OFFSET = 0x8_0000  # above the pages that Traffic writes, so the held write is told apart on TX
HELD_BYTES = 256  # a 64-DW write, header and four payload beats
DOORBELL = 5
EVENT_NAMES = {1: "link down", 2: "hot reset", 3: "FLR"}


class HeldPeerRound:
    """Host X sends a 64-DW window write toward side Y, then PEER_SPAD writes and a PEER_DB_SET ring. TX Y takes
    the window write's header and then holds tready low, an event of the failed side comes delay cycles after
    that header, and TX Y is released. Every peer write reached the head of its queue once the window write
    had started, so none is dropped or counted. With side X failed they are applied and the ring raises its
    MSI-X write behind the window write. With side Y failed its function reset leaves its registers clear."""

    def __init__(self, env, near, failed, code, delay, count, view):
        self.env = env
        self.near = near
        self.far = near.peer
        self.failed = failed
        self.code = code
        self.delay = delay
        self.view = view
        rng = env.rng
        self.values = {number: rng.getrandbits(32) | 1 for number in rng.sample(range(SPADS), count)}
        self.what = (f"{count} peer writes and a ring behind a write held on TX {self.far.name}, "
                     f"{EVENT_NAMES[code]} of side {failed.name} {delay} cycles after its header")
        self.mark = 0

    def window_write(self, tlp):
        return tlp.address == segment_base(self.near, *HELD_PLACE) + HELD_OFFSET

    async def hold_and_fail(self):
        env = self.env
        near, far = self.near, self.far
        await far.host.bar0_write(REG_DB_STATUS, [1 << DOORBELL])
        far.ctrl.tx_pause(0)
        await settle(env)
        self.mark = self.view.mark()
        stopper = cocotb.start_soon(far.ctrl.hold_tx_after(1, f"{self.what}: the window write"))
        data = bytes(env.rng.getrandbits(8) for _ in range(HELD_BYTES))
        near.host.window_write(HELD_PLACE[0], place_offset(HELD_PLACE, HELD_OFFSET), data)
        peers = [posted_write_tlp(near, REG_PEER_SPAD + 4 * number, [value]) for number, value in self.values.items()]
        peers.append(posted_write_tlp(near, REG_PEER_DB_SET, [1 << DOORBELL]))
        for tlp in peers:
            near.host.send(tlp)
        await stopper
        header = env.cycle
        await env.wait_for(lambda: all(getattr(tlp, "rx_end", None) is not None for tlp in peers), 1_000,
                           f"{self.what}: peer writes taken on RX {near.name}")
        assert env.cycle < header + self.delay, \
            f"{self.what}: the peer writes were taken on RX {near.name} only in cycle {env.cycle}, after the event"
        await env.cycles(header + self.delay - env.cycle)
        env.fail({self.failed: self.code})
        await env.cycles(EVENT_LATENCY + 40)
        far.ctrl.tx_pause(0.3)
        await env.cycles(400)

    async def check_live(self):
        """Side X failed: the peer writes are applied and the ring raises its vector behind the window write."""
        far = self.far
        spads = {number: await read(far, REG_SPAD + 4 * number) for number in self.values}
        assert spads == self.values, f"{self.what}: scratchpads {spads}, expected {self.values}"
        status = await read(far, REG_DB_STATUS)
        assert status >> DOORBELL & 1, f"{self.what}: DB_STATUS {status:#x}, doorbell {DOORBELL} not set"
        log = [tlp for _, tlp in far.ctrl.tx_log[self.mark:] if tlp is not None]
        order = ["write" if self.window_write(tlp) else self.view.vector_of(tlp) for tlp in log]
        order = [item for item in order if item is not None]
        assert order == ["write", DOORBELL], \
            f"{self.what}: TX {far.name} sent {order}, expected the window write and then vector {DOORBELL}"
        dropped = await read(far, REG_CONT_DROPPED)
        assert dropped == 0, f"{self.what}: CONT_DROPPED {dropped}, expected 0"

    async def check_reset(self):
        """Side Y failed: its scratchpads and doorbells read as its function reset left them, and no vector."""
        far = self.far
        spads = {number: await read(far, REG_SPAD + 4 * number) for number in self.values}
        assert not any(spads.values()), f"{self.what}: scratchpads {spads} after side {far.name}'s function reset"
        status = await read(far, REG_DB_STATUS)
        assert status == 0, f"{self.what}: DB_STATUS {status:#x} after side {far.name}'s function reset"
        seen = self.view.seen(self.mark)
        assert not seen, f"{self.what}: TX {far.name} sent vectors {seen}"
        dropped = await read(self.near, REG_CONT_DROPPED)
        assert dropped == 0, f"{self.what}: CONT_DROPPED {dropped}, expected 0"

    async def run(self):
        env = self.env
        await self.hold_and_fail()
        live = self.failed.peer
        if self.failed is self.near:
            await self.check_live()
        env.recover(self.failed)
        await reenumerate(env, self.failed)
        if self.failed is self.far:
            await self.check_reset()
            await enable_doorbells(self.far, self.view, [DOORBELL])
        await check_record(live, self.code, self.failed.name, self.what)
        await check_dropped(env, live, self.what)
        await clear_record(env)
        await env.rearm()


@cocotb.test()
@with_context
async def test_peer_writes_behind_held_write_kept_at_event(dut):
    """Peer writes behind a window write whose header TX Y has taken, with tready then held low across a hot
    reset or FLR of side X 10 to 70 cycles later, or a link down of side Y: all of them reached the head of
    their queue before the event, so none is dropped or counted."""
    env = await start(dut, "held_peer_malachite", watchdog=800_000)
    near, far = env.a, env.b
    view = Vectors(far)
    await enable_doorbells(far, view, [DOORBELL])
    rounds = [(near, 2, 10, 2), (near, 3, 10, 2), (near, 2, 70, 5), (near, 3, 40, 3), (far, 1, 20, 4)]
    for failed, code, delay, count in rounds:
        await HeldPeerRound(env, near, failed, code, delay, count, view).run()
    await env.quiesce()
    env.check()

# SEGMENTS AFTER RESETS
@cocotb.test()
@with_context
async def test_segments_invalid_after_global_reset_and_flr(dut):
    """Out of a global reset from random state the bridge is armed and a write to a segment never programmed is
    dropped and logged; after an FLR a write to a segment valid before it is dropped and logged the same way."""
    env = await start(dut, "segments_after_flr_jade", watchdog=300_000)
    status = (await bar0(env.a, REG_CONT_STATUS))[0]
    assert not status & STATUS_CONTAINED, f"CONT_STATUS {status:#x} out of the global reset"
    for side in env.sides:
        await clear_errors(side)
        side.host.window_write(0, place_offset(UNPROGRAMMED, 0x40), bytes(16))
        await env.quiesce()
        cause = (await bar0(side, REG_ERR_CAUSE))[0]
        dropped = (await bar0(side, REG_CNT_SEG_DROP))[0]
        assert cause == ERR_VALID | 6 and dropped == 1, f"side {side.name}: ERR_CAUSE {cause:#x}, CNT_SEG_DROP {dropped}"
    env.fail({env.a: 3})
    await env.cycles(100)
    env.recover(env.a)
    await reenumerate(env, env.a, segments=False)
    await clear_errors(env.a)
    await clear_record(env)
    await env.rearm()
    for window, table in SEGMENTS.items():
        for index in table:
            env.a.host.window_write(window, place_offset((window, index), 0x80), bytes(8))
    await env.quiesce()
    cause = (await bar0(env.a, REG_ERR_CAUSE))[0]
    dropped = (await bar0(env.a, REG_CNT_SEG_DROP))[0]
    assert cause == ERR_VALID | 6 and dropped == 3, f"after FLR: ERR_CAUSE {cause:#x}, CNT_SEG_DROP {dropped}"
    env.check()
