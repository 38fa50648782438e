import cocotb
from cocotbext.pcie.core.tlp import CplStatus

from tb.env import Env, LAYOUTS
from tb.controller import MAX_UNUSED_GRANTS
from tb.host import RequestAborted
from tb.memory import Answer
from tb.scoreboard import REAL_AFTER_EVENT
from test_reads import ENVS, with_context
from tb.model import (
    REG_CNT_UNEXP_CPL, REG_CNT_REFUSED, CONT_ALL_ONES, CONT_FAILED_B, CONT_HAS_HEADER, CONT_VALID, ERR_VALID, REG_CNT_MALFORMED, REG_CNT_SEG_DROP,
    REG_CONT_CAUSE, REG_CONT_CTRL, REG_CONT_DROPPED, REG_CONT_HDR0, REG_CONT_STATUS, REG_ERR_CAUSE, SEG_SHIFTS,
    STATUS_ARMED, STATUS_CONTAINED, STATUS_FLUSHED,
)

BOUND = 1_000  # cycles from an event to the last answer, the interface specification, Containment
BUDGET = 900  # answer beats the grants may commit in all-ones mode
PAGE = 4096

# window 0 segment 2 below 4 GB and segment 3 above, window 1 segment 1 above
SEGMENTS = {0: {2: 0x0000_0000_6A00_0000, 3: 0x0000_0042_0030_0000}, 1: {1: 0x0000_0030_0000_0000}}
PLACES = [(window, index) for window, table in SEGMENTS.items() for index in table]


def segment_base(side, window, index):
    return SEGMENTS[window][index] ^ (0x0100_0000 if side.name == "B" and window == 0 else 0)


def place_offset(place, offset):
    window, index = place
    return (index << SEG_SHIFTS[window]) + offset


async def start(dut, seed, watchdog, mps=(256, 256), mrrs=(512, 512), ext_tag=(True, True), credits=None,
                tx_pause=0.3, rx_gaps=0.2):
    env = Env(dut, seed=seed, watchdog=watchdog)
    ENVS.append(env)
    env.backpressure(tx_pause=tx_pause, rx_gaps=rx_gaps)
    for name, limits in (credits or {}).items():
        getattr(env, name.lower()).ctrl.set_credits(**limits)
    await env.reset()
    env.settings = {"mps": dict(zip("AB", mps)), "mrrs": dict(zip("AB", mrrs)), "ext_tag": dict(zip("AB", ext_tag))}
    await env.enumerate(mps=mps, mrrs=mrrs, ext_tag=ext_tag)
    for side in env.sides:
        await program_segments(env, side)
    await env.quiesce()
    return env


async def program_segments(env, side):
    for window, table in SEGMENTS.items():
        for index in table:
            await env.program_segment(side, window, index, segment_base(side, window, index))


async def reenumerate(env, side, segments=True):
    """The failed side's host enumerates its function again and reprograms the tables."""
    name = side.name
    await env.enumerate_side(side, LAYOUTS[name], env.settings["mps"][name], env.settings["mrrs"][name],
                             True, True, env.settings["ext_tag"][name])
    if segments:
        await program_segments(env, side)


async def bar0(side, offset, dwords=1):
    return await side.host.bar0_read(offset, dwords)


# TRAFFIC
class Traffic:
    """Paced random writes and reads from one host, stopped by the test or by its side failing."""

    def __init__(self, env, side, writes, reads, gap=(2, 12), largest=256):
        self.env = env
        self.side = side
        self.writes = writes
        self.reads = reads
        self.gap = gap
        self.largest = largest
        self.handles = []
        self.stop = False
        self.sent = 0
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        rng = self.env.rng
        host = self.side.host
        plan = ["write"] * self.writes + ["read"] * self.reads
        rng.shuffle(plan)
        for kind in plan:
            if self.stop or self.env.failed[self.side.name]:
                return
            place = rng.choice(PLACES)
            if kind == "write":
                size = rng.randint(1, self.largest)
                offset = place_offset(place, rng.randrange(64) * PAGE + rng.randrange(PAGE - size + 1) // 4 * 4)
                host.window_write(place[0], offset, bytes(rng.getrandbits(8) for _ in range(size)))
            else:
                size = rng.choice((4, 64, 512, 1024, PAGE))
                offset = place_offset(place, rng.randrange(64) * PAGE + (0 if size == PAGE else
                                      rng.randrange(PAGE - size + 1) // 4 * 4))
                self.handles.append((self.env.cycle, host.window_read(place[0], offset, size)))
            self.sent += 1
            await self.env.cycles(rng.randint(*self.gap))

    async def done(self):
        self.stop = True
        await self.task


def answer_kind(handle):
    """data, CA, ones or aborted for a finished read."""
    if handle.aborted:
        return "aborted"
    if handle.status == CplStatus.CA and len(handle.completions) == 1:
        return "CA"
    if handle.status == CplStatus.SC and handle.data and all(byte == 0xFF for byte in handle.data):
        return "ones"
    if handle.status == CplStatus.SC:
        return "data"
    return str(handle.status)


def answer_beats(size, max_payload):
    """Beats of an all-ones answer to an aligned read of size bytes."""
    return -(-size // max_payload) + -(-size // 64)


async def wait_answers(env, handles, limit, what):
    await env.wait_for(lambda: all(handle.finished for handle in handles), limit, f"answers to {what}")


# CONTAINMENT BLOCK
async def read_record(side):
    cause = (await bar0(side, REG_CONT_CAUSE))[0]
    header = await bar0(side, REG_CONT_HDR0, 2) + await bar0(side, REG_CONT_HDR0 + 8, 2)
    return cause, header


def expected_cause(code, failed):
    return CONT_VALID | code | (CONT_FAILED_B if failed == "B" else 0)


async def check_record(side, code, failed, what):
    """CONT_CAUSE read by host side against the event the test caused."""
    cause = (await bar0(side, REG_CONT_CAUSE))[0]
    want = expected_cause(code, failed)
    assert cause & ~CONT_HAS_HEADER == want, f"{what}: CONT_CAUSE {cause:#x}, expected {want:#x} (bit 30 open)"
    return cause


async def check_contained(side, what):
    status = (await bar0(side, REG_CONT_STATUS))[0]
    assert status & STATUS_CONTAINED, f"{what}: CONT_STATUS {status:#x}, not contained"
    return status


async def check_dropped(env, side, what, extra=0):
    """CONT_DROPPED against the writes the scoreboard saw go missing, then the model takes the count."""
    await env.quiesce()
    low, high = env.scoreboard.dropped_bounds()
    counted = env.model.cont.dropped if not env.model.cont.dropped_known else 0
    value = (await bar0(side, REG_CONT_DROPPED))[0]
    low, high = low + counted + extra, high + counted + extra
    assert low <= value <= high, f"{what}: CONT_DROPPED {value}, the writes that went missing give {low} to {high}"
    env.model.cont.settle_dropped(value)
    env.scoreboard.settle_dropped()
    return value


async def clear_record(env):
    await env.a.host.bar0_write(REG_CONT_CAUSE, [CONT_VALID])
    await env.a.host.bar0_write(REG_CONT_DROPPED, [0])
    env.model.cont.settle_dropped(0)
    env.scoreboard.settle_dropped()


async def clear_errors(side):
    await side.host.bar0_write(REG_ERR_CAUSE, [ERR_VALID])
    await side.host.bar0_write(REG_CNT_MALFORMED, [0, 0])
    await side.host.bar0_write(REG_CNT_SEG_DROP, [0, 0])


async def set_all_ones(side, on):
    await side.host.bar0_write(REG_CONT_CTRL, [CONT_ALL_ONES if on else 0])


async def after_rearm_traffic(env, writes=40, reads=12):
    """Traffic both ways once re-armed, checked by the model, then every far memory compared."""
    flows = [Traffic(env, side, writes, reads) for side in env.sides]
    for flow in flows:
        await flow.task
    handles = [handle for flow in flows for _, handle in flow.handles]
    await wait_answers(env, handles, 40_000, "reads after re-arm")
    kinds = {answer_kind(handle) for handle in handles}
    assert kinds <= {"data"}, f"reads after re-arm answered {kinds}"
    await env.quiesce(40_000)
    env.check()


async def first_cycle_access(env, side, failures):
    """In the cycle the function reset ends a posted write is presented, refused with cause 4 and logged."""
    address = side.host.bars[0] + 0x2080
    tlp = side.host.memory_tlp(True, address)
    tlp.set_addr_be_data(address, b"\x01\x00\x00\x00")
    side.host.send(tlp)
    frame_cycle = env.cycle
    await env.wait_for(lambda: getattr(tlp, "rx_cycle", None) is not None, 400, f"side {side.name}: first write taken")
    return frame_cycle, tlp


def record_status(what, status, contained, armed=()):
    problems = []
    if bool(status & STATUS_CONTAINED) != contained:
        problems.append(f"contained bit {status & 1}")
    for name in "AB":
        if bool(status & STATUS_ARMED[name]) != (name in armed):
            problems.append(f"side {name} armed bit wrong")
    if contained and not status & STATUS_FLUSHED:
        problems.append("flush not finished while quiet")
    assert not problems, f"{what}: CONT_STATUS {status:#x}: {', '.join(problems)}"



# LINK DOWN IN MID-TRAFFIC
async def fail_in_traffic(env, failed, code, what, writes=60, reads=16):
    """Both hosts run traffic, the side fails in the middle of it, and the live host's reads are all answered."""
    live = failed.peer
    flows = {side.name: Traffic(env, side, writes, reads) for side in env.sides}
    await env.wait_for(lambda: all(flow.sent >= 12 for flow in flows.values()) and failed.ctrl.rx_in_tlp,
                       20_000, f"{what}: traffic on both RX with side {failed.name} inside a TLP")
    event = env.cycle + 1
    env.fail({failed: code})
    await env.cycles(env.rng.randint(20, 60))
    await flows[live.name].done()
    await flows[failed.name].done()
    before = [handle for _, handle in flows[live.name].handles if getattr(handle.request, "rx_cycle", event) < event]
    await wait_answers(env, before, BOUND + 200, f"{what}: side {live.name} reads outstanding at the event")
    await wait_answers(env, [handle for _, handle in flows[live.name].handles], 4 * BOUND,
                       f"{what}: side {live.name} reads sent while contained")
    late = [handle for handle in before if max(c.offered for c in handle.completions) > event + BOUND]
    assert not late, f"{what}: {len(late)} read(s) of side {live.name} answered more than {BOUND} cycles after the event"
    kinds = {answer_kind(handle) for _, handle in flows[live.name].handles}
    mode = "ones" if live.state.all_ones else "CA"
    assert kinds <= {"data", mode}, f"{what}: side {live.name} reads answered {kinds}, expected data or {mode}"
    stranded = [h for _, h in flows[failed.name].handles if not h.finished]
    assert not stranded, f"{what}: {len(stranded)} read(s) of the failed side left waiting"
    return event


async def recover_and_rearm(env, failed, code, what, order):
    live = failed.peer
    await env.cycles(env.rng.randint(100, 300))
    await check_contained(live, what)
    await check_record(live, code, failed.name, what)
    env.recover(failed)
    await first_cycle_access(env, failed, [])
    await reenumerate(env, failed)
    # A far completion longer than the reset Max_Payload_Size can reach RX before the write and is
    # logged first as malformed, so the write is checked through the refused count, and the log
    # itself through the model's comparison of every register read
    cause = (await bar0(failed, REG_ERR_CAUSE))[0]
    refused = (await bar0(failed, REG_CNT_REFUSED))[0]
    assert cause in (ERR_VALID | 4, ERR_VALID | 1), f"{what}: first error after the reset logged {cause:#x}, expected cause 4, or 1 for a far completion over the reset MPS"
    assert refused >= 1, f"{what}: the write in the first cycle after the reset was not refused (CNT_REFUSED {refused})"
    await check_record(failed, code, failed.name, f"{what}, read by the failed side")
    await check_dropped(env, live, what)
    await clear_errors(failed)
    await clear_record(env)
    waited = await env.rearm(order=order)
    env.log.info("%s: re-armed %d cycles after the arm writes", what, waited)
    status = (await bar0(live, REG_CONT_STATUS))[0]
    record_status(f"{what}, after re-arm", status, contained=False)


@cocotb.test()
@with_context
async def test_link_down_each_side_mid_traffic_then_rearm(dut):
    """Link down of A, then of B, under writes and reads both ways: drops counted, reads answered once, re-arm."""
    env = await start(dut, "link_down_basalt", watchdog=600_000)
    for failed, order in ((env.a, ("A", "B")), (env.b, ("A", "B"))):
        what = f"link down of side {failed.name}"
        await fail_in_traffic(env, failed, 1, what)
        await recover_and_rearm(env, failed, 1, what, order if failed.name == "A" else order[::-1])
        await after_rearm_traffic(env, writes=30, reads=8)


@cocotb.test()
@with_context
async def test_hot_reset_and_flr_each_side_mid_traffic(dut):
    """Hot reset of each side, then FLR of each side, alone under traffic, each followed by re-arm and traffic."""
    env = await start(dut, "hot_flr_cobalt", watchdog=900_000)
    await set_all_ones(env.b, True)
    for code, failed in ((2, env.a), (2, env.b), (3, env.b), (3, env.a)):
        what = f"{'hot reset' if code == 2 else 'FLR'} of side {failed.name}"
        await fail_in_traffic(env, failed, code, what, writes=40, reads=12)
        await recover_and_rearm(env, failed, code, what, ("B", "A"))
        await set_all_ones(env.b, True)
        await after_rearm_traffic(env, writes=20, reads=6)


# SPLIT READ
@cocotb.test()
@with_context
async def test_link_down_in_split_read_partly_issued(dut):
    """A 4 KB read in eight pieces, three issued with some completions back and the fourth held by NP credit.

    Round 1: the far link drops, so exactly one synthesized answer. Round 2: the requester's link drops, so no
    answer, and the far completions that follow are dropped without a log. After each re-arm a read reusing
    the tag gets its own data."""
    env = await start(dut, "split_read_jasper", watchdog=400_000, credits={"B": {"nph": 3}, "A": {"nph": 3}})
    for round_number, (host_side, failed) in enumerate(((env.a, env.b), (env.a, env.a))):
        far = host_side.peer
        what = f"round {round_number + 1}, side {failed.name} fails"
        await set_all_ones(host_side, round_number == 0)
        far.ctrl.hold_credits()
        far.mem.answer = Answer(split=64, hold_after=2)
        mark = len(far.mem.requests)
        handle = host_side.host.window_read(0, place_offset((0, 2), 0x4_0000), PAGE)
        await env.wait_for(lambda: len(far.mem.requests) - mark >= 3 and all(len(r.sent) >= 2 for r in
                           far.mem.requests[mark:mark + 3]), 6_000, f"{what}: three pieces with two completions each")
        await env.cycles(30)
        held = far.mem.requests[mark:]
        assert len(held) == 3, f"{what}: {len(held)} pieces issued with NP credit for three"
        event = env.cycle + 1
        env.fail({failed: 1})
        far.mem.answer = Answer()
        if failed is host_side:
            for request in held:
                far.mem.release(request)
            await env.cycles(400)
            assert handle.aborted, f"{what}: read of the failed side was answered"
        else:
            await wait_answers(env, [handle], BOUND + 200, what)
            kind = answer_kind(handle)
            assert kind == ("ones" if round_number == 0 else "CA"), f"{what}: answered {kind}"
            assert len(handle.completions) == (PAGE // host_side.state.max_payload if kind == "ones" else 1)
            assert max(c.offered for c in handle.completions) <= event + BOUND
        far.ctrl.release_credits()
        env.recover(failed)
        await reenumerate(env, failed)
        if failed is host_side:
            unexpected = (await bar0(far, REG_CNT_UNEXP_CPL))[0]
            assert unexpected == 0, f"{what}: {unexpected} unexpected completions counted on side {far.name}"
        await check_dropped(env, env.a, what)
        await clear_record(env)
        await env.rearm()
        host_side.host.next_tag = handle.request.tag
        again = host_side.host.window_read(0, place_offset((0, 2), 0x4_0000), PAGE)
        await wait_answers(env, [again], 8_000, f"{what}: read reusing the tag")
        assert answer_kind(again) == "data", f"{what}: read reusing the tag answered {answer_kind(again)}"
        await env.quiesce()
    env.check()


# BOUND
async def bound_round(env, host_side, mode, what):
    """Load the live side's reads, drop the far link and measure from the event to the last answer beat."""
    far = host_side.peer
    await set_all_ones(host_side, mode == "ones")
    await env.quiesce()
    if mode == "ones":
        # Grants issued before ALL_ONES was set are not taken back, so register reads use them up first.
        for _ in range(MAX_UNUSED_GRANTS):
            await bar0(host_side, REG_CONT_STATUS)
        await env.quiesce()
        idle = BUDGET // answer_beats(PAGE, host_side.state.max_payload)
        assert host_side.ctrl.grants == idle, \
            f"{what}: {host_side.ctrl.grants} unused grants once the old ones were used, the budget gives {idle}"
    host_side.ctrl.tx_pause(1.0)
    handles = []
    mark = len(far.mem.requests)
    if mode == "CA":
        for number in range(160):
            handles.append(host_side.host.window_read(0, place_offset((0, 2), 0x1_0000 + 512 * number), 512))
        await env.wait_for(lambda: len(far.mem.requests) - mark >= 128 and not far.mem.jobs, 20_000,
                           f"{what}: 128 pieces answered in full")
    else:
        for number in range(16):
            handles.append(host_side.host.window_read(0, place_offset((0, 2), 0x10_0000 + PAGE * number), PAGE))
        await env.cycles(3_000)
    await env.cycles(200)
    outstanding = [handle for handle in handles if getattr(handle.request, "rx_cycle", None) is not None]
    event = env.cycle + 1
    env.fail({far: 1})
    host_side.ctrl.tx_pause(0)
    await wait_answers(env, outstanding, 4 * BOUND, f"{what}: reads outstanding at the event")
    last = max(c.offered + (c.length + 15) // 16 for h in outstanding for c in h.completions)
    figure = last - event
    cocotb.log.info("RESULT containment bound, %s: %d reads answered within %d cycles of the link down",
                    what, len(outstanding), figure)
    await wait_answers(env, handles, 20_000, f"{what}: reads sent after the event")
    env.recover(far)
    await reenumerate(env, far)
    await check_dropped(env, host_side, what)
    await clear_record(env)
    await env.rearm()
    await env.quiesce()
    return figure, len(outstanding)


@cocotb.test()
@with_context
async def test_containment_bound_all_tags_and_budget(dut):
    """The 1,000-cycle bound: 128 arrived 512-byte reads and a full NP queue in CA mode, and 4 KB reads at the
    budget in all-ones mode at near MPS 256 and 128, each with TX X held until the far link drops."""
    env = await start(dut, "bound_granite", watchdog=700_000, mps=(256, 128), tx_pause=0, rx_gaps=0)
    figures = []
    for host_side, mode in ((env.a, "CA"), (env.a, "ones"), (env.b, "ones")):
        what = f"{mode} mode, near MPS {host_side.state.max_payload}"
        figures.append((what, *await bound_round(env, host_side, mode, what)))
    problems = []
    over = [f"{what}: {figure} cycles for {count} reads" for what, figure, count in figures if figure > BOUND]
    if over:
        problems.append(f"containment bound of {BOUND} cycles missed: {'; '.join(over)}")
    limited = [error for error in env.scoreboard.errors if REAL_AFTER_EVENT in error]
    if limited:
        problems.append(f"known RTL limitation: {len(limited)} read(s) of the live side whose answer the tag tracker "
                        f"had begun to build were finished with real data after the far link dropped, where the "
                        f"synthesized response is owed")
    try:
        env.check()
    except AssertionError as error:
        problems.append(str(error))
    assert not problems, "; ".join(problems)


# QUEUED TOWARD THE FAILED SIDE
async def register_read(host):
    try:
        await host.bar0_read(0x000)
    except RequestAborted:
        return "aborted"
    return "answered"

@cocotb.test()
@with_context
async def test_link_down_with_completions_queued_toward_failed_side(dut):
    """Host B's BAR0 and window reads answered into a held TX B when link B drops: after it returns nothing
    from before the event leaves on TX B, and reads that reuse the tags get their own answers."""
    env = await start(dut, "stale_cpl_quartz", watchdog=300_000)
    host = env.b.host
    env.b.ctrl.tx_pause(1.0)
    first_tag = host.next_tag
    handles = [host.window_read(0, place_offset((0, 2), 0x2_0000 + 256 * n), 256) for n in range(8)]
    registers = [cocotb.start_soon(register_read(host)) for _ in range(4)]
    await env.wait_for(lambda: not env.a.mem.jobs and len(env.a.mem.requests) >= 8, 4_000, "far data for B's reads")
    await env.cycles(100)
    env.fail({env.b: 1})
    env.b.ctrl.tx_pause(0.3)
    await env.cycles(300)
    outcomes = [await task for task in registers]
    assert outcomes == ["aborted"] * 4, f"BAR0 reads of the failed side: {outcomes}"
    assert all(handle.aborted for handle in handles), "a read of the failed side was answered"
    env.recover(env.b)
    await reenumerate(env, env.b)
    await check_dropped(env, env.a, "completions queued toward B")
    await clear_record(env)
    await env.rearm()
    host.next_tag = first_tag
    again = [host.window_read(0, place_offset((0, 2), 0x2_0000 + 256 * n), 256) for n in range(8)]
    await wait_answers(env, again, 8_000, "reads that reuse the tags")
    assert {answer_kind(handle) for handle in again} == {"data"}
    await env.quiesce()
    env.check()


@cocotb.test()
@with_context
async def test_link_down_with_unstarted_writes_ahead_of_completion(dut):
    """Writes from A toward B held by zero posted credit, and host B's read of A whose answer waits behind them:
    link A drops, the writes are dropped and counted, and the read is still answered within the bound."""
    env = await start(dut, "retire_flint", watchdog=300_000, credits={"B": {"ph": 0}})
    for number in range(6):
        env.a.host.window_write(0, place_offset((0, 2), 0x3_0000 + 64 * number), bytes(range(64)))
    await env.cycles(200)
    handle = env.b.host.window_read(0, place_offset((0, 2), 0x3_8000), 128)
    await env.wait_for(lambda: any(r.finished is not None for r in env.a.mem.requests), 4_000, "far completions on RX A")
    await env.cycles(100)
    assert not handle.finished, "the answer did not wait behind the writes held by credit"
    event = env.cycle + 1
    env.fail({env.a: 1})
    await wait_answers(env, [handle], BOUND + 200, "read of B behind the dropped writes")
    assert max(c.offered for c in handle.completions) <= event + BOUND
    assert answer_kind(handle) == "CA", f"read answered {answer_kind(handle)}, expected one CA"
    env.b.ctrl.set_credits(ph=32)
    env.recover(env.a)
    await reenumerate(env, env.a)
    value = await check_dropped(env, env.b, "writes held by credit")
    assert value >= 6, f"CONT_DROPPED {value}, six writes were held by credit"
    await clear_record(env)
    await env.rearm()
    await after_rearm_traffic(env, writes=10, reads=4)


@cocotb.test()
@with_context
async def test_link_down_while_write_payload_trickles(dut):
    """A 256-byte write whose payload trickles in under heavy RX gaps is cut by link A dropping after two beats."""
    env = await start(dut, "trickle_slate", watchdog=200_000)
    env.a.ctrl.rx_gaps(0.85)
    tlp = env.a.host.window_write(0, place_offset((0, 2), 0x5_0000), bytes(range(256)))
    await env.wait_for(lambda: env.a.ctrl.rx_current is tlp and env.a.ctrl.rx_beats >= 3, 4_000, "two payload beats")
    env.fail({env.a: 1})
    await env.cycles(200)
    assert getattr(tlp, "rx_end", None) is None, "the write was taken whole before the link dropped"
    env.a.ctrl.rx_gaps(0.2)
    env.recover(env.a)
    await reenumerate(env, env.a)
    await check_dropped(env, env.b, "write cut on RX")
    await clear_record(env)
    await env.rearm()
    await after_rearm_traffic(env, writes=10, reads=2)
