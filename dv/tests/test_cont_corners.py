import cocotb
from cocotb.triggers import RisingEdge, Timer
from cocotbext.pcie.core.tlp import CplStatus, TlpType

from tb.env import INITIATED_RESET_CYCLES, LAYOUTS
from tb.host import RequestAborted
from tb.memory import Answer
from tb.model import (
    BAR0_ID_VALUE, CFG_BAR0, CFG_COMMAND, CFG_DEVICE_CONTROL, CFG_ID, DEVCTL_INITIATE_FLR, ERR_VALID, MASK64,
    REG_CNT_MALFORMED, REG_CNT_UNEXP_CPL, REG_ERR_CAUSE, REG_ID, REG_SEG_TABLE, REG_SIDE, REG_WINDOWS,
)
from tb.tlp_stream import TnbTlp, header_dwords
from test_cont import (
    BOUND, PAGE, Traffic, after_rearm_traffic, answer_kind, bar0, check_dropped, check_record, clear_errors,
    clear_record, place_offset, reenumerate, set_all_ones, start, wait_answers, with_context,
)
from test_cont_races import at_cycle, header_cycle, when

RESET_RUN = 12  # RX ready low for at least this many cycles marks a function reset


# HELPERS
class ReadyWatch:
    """RX ready of one side sampled every cycle, to find the function resets it went through."""

    def __init__(self, env, side):
        self.env = env
        self.ready = side.ctrl.rx_bus.tready
        self.samples = []
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        edge = RisingEdge(self.env.dut.i_clk)
        while True:
            await edge
            self.samples.append((self.env.cycle, self.ready.value.binstr != "1"))

    def resets(self):
        """(first cycle, length) of every run of low ready of RESET_RUN cycles or more."""
        runs, begin, length = [], None, 0
        for cycle, low in self.samples + [(None, False)]:
            if low:
                begin = cycle if not length else begin
                length += 1
            else:
                if length >= RESET_RUN:
                    runs.append((begin, length))
                length = 0
        return runs

    def stop(self):
        self.task.kill()


def flr_write(side):
    tlp = side.host.config_tlp(TlpType.CFG_WRITE_0, CFG_DEVICE_CONTROL)
    control = side.state.device_control | DEVCTL_INITIATE_FLR
    tlp.data = bytearray(control.to_bytes(4, "little"))
    return tlp


def bar0_read_tlp(side, offset, dwords=1):
    host = side.host
    address = host.bars[0] + offset
    tlp = host.memory_tlp(False, address)
    tlp.tag = host.allocate_tag()
    tlp.address = address
    tlp.length = dwords
    tlp.first_be, tlp.last_be = 0xF, (0xF if dwords > 1 else 0)
    return tlp


async def outcome(task):
    """The completion a request task returned, or None when the scoreboard told it none will come."""
    try:
        return await task
    except RequestAborted:
        return None


def tx_completions(side, tlp, since=0):
    """(cycle, completion) seen on TX of side for the request tlp."""
    key = (int(tlp.requester_id), tlp.tag)
    return [(cycle, seen) for cycle, seen in side.ctrl.tx_log[since:]
            if seen is not None and seen.is_completion() and (int(seen.requester_id), seen.tag) == key]


async def rearm_side(env, failed, code, what):
    """Re-enumerate the failed side, check the record from the live side and re-arm."""
    await reenumerate(env, failed)
    await check_record(failed.peer, code, failed.name, what)
    await check_dropped(env, failed.peer, what)
    await clear_record(env)
    await env.rearm()


# INITIATE FLR BEHIND QUEUED LOCAL COMPLETIONS
@cocotb.test()
@with_context
async def test_initiate_flr_behind_queued_local_completions(dut):
    """Host B queues configuration and BAR0 reads behind a held TX B, then writes Initiate FLR. Every earlier
    completion leaves in request order, then the Initiate FLR completion, and only then the reset."""
    env = await start(dut, "flr_queue_cedar", watchdog=200_000, rx_gaps=0)
    side = env.b
    flow = Traffic(env, env.a, 20, 6)
    await env.wait_for(lambda: flow.sent >= 4, 10_000, "traffic from A")
    side.ctrl.tx_pause(1.0)
    requests = [side.host.config_tlp(TlpType.CFG_READ_0, register) for register in (CFG_ID, CFG_COMMAND, CFG_DEVICE_CONTROL)]
    requests += [bar0_read_tlp(side, offset, dwords) for offset, dwords in ((REG_ID, 1), (REG_WINDOWS, 2), (REG_SIDE, 1))]
    tasks = []
    for tlp in requests:
        tasks.append(cocotb.start_soon(outcome(side.host.request(tlp))))
        await env.cycles(2)
    flr = flr_write(side)
    tasks.append(cocotb.start_soon(outcome(side.host.request(flr))))
    requests.append(flr)
    await env.wait_for(lambda: getattr(flr, "rx_end", None) is not None, 2_000, "Initiate FLR write on RX B")
    await env.cycles(60)
    assert not any(tx_completions(side, tlp) for tlp in requests), "a local completion left while TX B was held"

    watch = ReadyWatch(env, side)
    side.ctrl.tx_pause(0.3)
    await env.cycles(400)
    watch.stop()
    results = [await task for task in tasks]
    missing = [tlp.summary() for tlp, result in zip(requests, results) if result is None]
    assert not missing, f"no completion for {missing}, queued ahead of or with the Initiate FLR write"
    starts = [header_cycle(side, result) for result in results]
    assert starts == sorted(starts), f"local completions left in cycles {starts}, not in request order"
    resets = watch.resets()
    assert len(resets) == 1, f"RX B low for runs {resets}, expected one function reset"
    assert resets[0][0] > starts[-1], \
        f"function reset from cycle {resets[0][0]}, before the Initiate FLR completion in cycle {starts[-1]}"

    await flow.done()
    await wait_answers(env, [handle for _, handle in flow.handles], 4_000, "reads from A")
    assert {answer_kind(handle) for _, handle in flow.handles} <= {"data", "CA"}
    await rearm_side(env, side, 4, "Initiate FLR behind local completions")
    await after_rearm_traffic(env, writes=10, reads=4)


# COVERED INITIATE FLR WRITES
async def covered_round(env, writes, fail=None, what=""):
    """Host B writes Initiate FLR writes times behind a held TX B, then TX B goes on. With fail (code, delay) TX B
    is held again once the first completion has started and side B fails delay cycles later."""
    side = env.b
    side.ctrl.tx_pause(1.0)
    tlps, tasks = [], []
    for number in range(writes):
        tlp = flr_write(side)
        tlps.append(tlp)
        tasks.append(cocotb.start_soon(outcome(side.host.request(tlp))))
        await env.wait_for(lambda: getattr(tlp, "rx_end", None) is not None, 2_000, f"{what}: write {number + 1} on RX B")
        await env.cycles(30)
    mark = len(side.ctrl.tx_log)
    watch = ReadyWatch(env, side)
    side.ctrl.tx_pause(0)
    first = await when(env, lambda: tx_completions(side, tlps[0], mark), 400, f"{what}: first completion on TX B")
    if fail is not None:
        side.ctrl.tx_pause(1.0)
        code, delay = fail
        await at_cycle(env, first + delay - 1)
        env.fail({side: code})
        await env.cycles(100)
        env.recover(side)
        side.ctrl.tx_pause(0)
    await env.cycles(300)
    watch.stop()
    results = [await task for task in tasks]
    return tlps, results, first, watch.resets(), mark


@cocotb.test()
@with_context
async def test_covered_initiate_flr_writes(dut):
    """Three Initiate FLR writes behind a held TX B: one reset, and the two covered completions after it ends with
    the Completer ID from before it. Then a link down during the reset and a hot reset after it, with the
    covered completion still held: it is dropped."""
    env = await start(dut, "covered_flr_walnut", watchdog=300_000, rx_gaps=0)
    side = env.b
    what = "three writes"
    tlps, results, first, resets, mark = await covered_round(env, 3, what=what)
    assert all(result is not None and result.status == CplStatus.SC for result in results), \
        f"{what}: completions {[None if r is None else r.status for r in results]}, expected SC for all three"
    assert len(resets) == 1 and resets[0][0] > first, f"{what}: resets {resets} around the first completion in cycle {first}"
    late = [header_cycle(side, result) for result in results[1:]]
    reset_end = resets[0][0] + resets[0][1]
    assert all(cycle > first + INITIATED_RESET_CYCLES and cycle >= reset_end - 1 for cycle in late), \
        f"{what}: covered completions in cycles {late}, the reset ran from {resets[0][0]} for {resets[0][1]} cycles"
    ids = {int(result.completer_id) for result in results}
    assert ids == {int(LAYOUTS['B'].bus << 8 | LAYOUTS['B'].device << 3)}, \
        f"{what}: Completer IDs {[hex(i) for i in ids]}, expected the ID from before the reset"
    await rearm_side(env, side, 4, what)

    for code, delay in ((1, 4), (2, 60)):
        what = f"{'link down' if code == 1 else 'hot reset'} {delay} cycles after the first completion"
        tlps, results, first, resets, mark = await covered_round(env, 2, fail=(code, delay), what=what)
        assert results[0] is not None and results[0].status == CplStatus.SC, f"{what}: first write not completed"
        sent = tx_completions(side, tlps[1], mark)
        assert not sent, f"{what}: covered completion sent in cycle {sent[0][0]} after the side failed"
        await rearm_side(env, side, 4, what)
    await after_rearm_traffic(env, writes=10, reads=4)


@cocotb.test()
@with_context
async def test_second_initiate_flr_around_first_completion(dut):
    """A second Initiate FLR write reaches RX B from about four cycles before to three after the first write's
    completion starts on TX B. Taken by the cycle after that start, it is covered: one reset, and its completion
    after the reset. Queued on a grant from before the reset and not taken by then, the controller never sends
    it. Sent later, it waits for a new grant, is taken after the reset ends and starts a reset of its own."""
    env = await start(dut, "covered_sweep_cobalt", watchdog=150_000, rx_gaps=0, tx_pause=0)
    side = env.b
    outcomes, problems = [], []
    for lead in range(-4, 4):
        what = f"second Initiate FLR presented {lead:+d} cycles from the TX release"
        side.ctrl.tx_pause(1.0)
        first, second = flr_write(side), flr_write(side)
        tasks = [cocotb.start_soon(outcome(side.host.request(first)))]
        await env.wait_for(lambda: getattr(first, "rx_end", None) is not None, 2_000, f"{what}: first write on RX B")
        await env.cycles(30)
        watch = ReadyWatch(env, side)
        release = env.cycle + 8
        for cycle, action in sorted([(release, "release"), (release + lead, "send")]):
            await at_cycle(env, cycle)
            if action == "release":
                side.ctrl.tx_pause(0)
            else:
                tasks.append(cocotb.start_soon(outcome(side.host.request(second))))
        await env.cycles(400)
        watch.stop()
        lost = [tlp for tlp, task in zip((first, second), tasks) if not task.done()]
        for tlp, task in zip((first, second), tasks):
            if not task.done():
                # reported, then taken off the scoreboard so that the rest of the sweep can run
                key = (int(tlp.requester_id), tlp.tag)
                env.scoreboard.completions["B"].pop(key, None)
                env.scoreboard.waiters["B"].pop(key, None)
                task.kill()
        if getattr(second, "withdrawn", False) and not lost:
            resets = watch.resets()
            assert tasks[1].result() is None, f"{what}: second write withdrawn by the controller and answered"
            assert len(resets) == 1, f"{what}: second write withdrawn, resets {resets}"
            outcomes.append((lead, None, len(resets)))
            await rearm_side(env, side, 4, what)
            continue
        if lost:
            taken = getattr(second, "rx_cycle", None)
            problems.append(f"{what}: no completion for the {'first' if first in lost else 'second'} write within 400 "
                            f"cycles (second write taken in cycle {taken}, resets {watch.resets()})")
            outcomes.append((lead, None, len(watch.resets())))
            await rearm_side(env, side, 4, what)
            continue
        results = [await task for task in tasks]
        assert all(result is not None and result.status == CplStatus.SC for result in results), \
            f"{what}: completions {[None if r is None else r.status for r in results]}, expected SC for both"
        started = header_cycle(side, results[0])
        answered = header_cycle(side, results[1])
        taken = second.rx_cycle
        resets = watch.resets()
        delta = taken - started
        outcomes.append((lead, delta, len(resets)))
        assert resets and resets[0][0] > started, f"{what}: resets {resets}, first completion in cycle {started}"
        reset_end = resets[0][0] + resets[0][1]
        if delta <= 1:
            assert len(resets) == 1, f"{what}: taken {delta:+d} cycles from the first completion, resets {resets}"
            assert answered > started + INITIATED_RESET_CYCLES and answered >= reset_end - 1, \
                f"{what}: covered completion in cycle {answered}, reset {resets[0]}"
        else:
            assert taken >= reset_end, f"{what}: taken on RX B in cycle {taken}, during the reset {resets[0]}"
            assert len(resets) == 2 and resets[1][0] > answered, \
                f"{what}: taken after the reset, completion in cycle {answered}, resets {resets}"
        await rearm_side(env, side, 4, what)
    env.log.info("second Initiate FLR sweep (lead, RX take minus first completion, resets): %s", outcomes)
    assert not problems, "; ".join(problems)
    assert {delta <= 1 for _, delta, _ in outcomes if delta is not None} == {True, False}, \
        f"the sweep did not cross the window: {outcomes}"
    await after_rearm_traffic(env, writes=10, reads=4)


# REQUESTS AROUND THE FIRST INITIATE FLR COMPLETION
PROBE_LEADS = tuple(range(-10, 8)) + tuple(range(8, 33, 3))
PROBE_ENTRY = REG_SEG_TABLE[1] + 8 * 7 + 4  # base bits 63:32 of an unused segment, which a function reset keeps
PROBE_LIMIT = 400


def table_write(side, offset, value):
    host = side.host
    address = host.bars[0] + offset
    tlp = host.memory_tlp(True, address)
    tlp.address = address
    tlp.data = bytearray((value & 0xFFFFFFFF).to_bytes(4, "little"))
    tlp.length = 1
    tlp.first_be, tlp.last_be = 0xF, 0
    return tlp


def expected_completion(env, side, tlp):
    """The completion the model owes a request just sent, or None."""
    queue = env.scoreboard.completions[side.name].get((int(tlp.requester_id), tlp.tag))
    return queue[-1] if queue else None


def forget_request(env, side, tlp, task):
    """Take a request that got no completion off the scoreboard, once reported, so the sweep can go on."""
    key = (int(tlp.requester_id), tlp.tag)
    env.scoreboard.completions[side.name].pop(key, None)
    env.scoreboard.waiters[side.name].pop(key, None)
    task.kill()


async def probe_round(env, kind, lead, what):
    """One Initiate FLR write held on TX B, TX B released, and the probe (a configuration read of the Command
    register or a BAR0 write of a segment base) presented lead cycles from the release."""
    side = env.b
    side.ctrl.tx_pause(1.0)
    first = flr_write(side)
    task = cocotb.start_soon(outcome(side.host.request(first)))
    await env.wait_for(lambda: getattr(first, "rx_end", None) is not None, 2_000, f"{what}: Initiate FLR write on RX B")
    await env.cycles(30)
    if kind == "read":
        probe = side.host.config_tlp(TlpType.CFG_READ_0, CFG_COMMAND)
    else:
        probe = table_write(side, PROBE_ENTRY, env.rng.getrandbits(32))
    trial = {"probe": probe, "answer": None, "expected": None}
    watch = ReadyWatch(env, side)
    release = env.cycle + 16
    for cycle, action in sorted([(release, "release"), (release + lead, "probe")], key=lambda pair: pair[0]):
        await at_cycle(env, cycle)
        if action == "release":
            side.ctrl.tx_pause(0)
        elif kind == "read":
            trial["answer"] = cocotb.start_soon(outcome(side.host.request(probe)))
            await Timer(1, "ps")
            trial["expected"] = expected_completion(env, side, probe)
        else:
            side.host.send(probe)
    await env.cycles(PROBE_LIMIT)
    watch.stop()
    result = await task
    assert result is not None and result.status == CplStatus.SC, f"{what}: Initiate FLR write completed with {result}"
    trial["started"] = header_cycle(side, result)
    resets = watch.resets()
    assert len(resets) == 1 and resets[0][0] > trial["started"], \
        f"{what}: RX B low for runs {resets} around the Initiate FLR completion in cycle {trial['started']}, " \
        f"expected one reset"
    trial["reset"] = resets[0]
    trial["taken"] = getattr(probe, "rx_cycle", None)
    return trial


def read_label(env, trial, what):
    """Where the configuration read fell. The scoreboard has checked its completion against the model."""
    probe, answer = trial["probe"], trial["answer"]
    taken = trial["taken"]
    if getattr(probe, "withdrawn", False):
        assert answer.done() and answer.result() is None, f"{what}: read withdrawn by the controller and answered"
        return "withdrawn"
    if not answer.done():
        forget_request(env, env.b, probe, answer)
        raise AssertionError(f"{what}: taken on RX B in cycle {taken} (reset {trial['reset']}) and never answered")
    reply = answer.result()
    assert reply is not None, f"{what}: taken on RX B in cycle {taken} and dropped"
    if taken > trial["started"] + 1:
        return "after"
    before = trial["expected"]
    assert before is not None, f"{what}: taken behind the Initiate FLR write with no completion owed by the model"
    return "behind, value before the reset" if bytes(reply.data) == bytes(before.data) else "behind, value the reset left"


async def write_label(env, trial, old):
    """Where the BAR0 write fell, from the segment base read back after re-enumeration. The scoreboard checks
    the base, ERR_CAUSE and Device Status against the model, which knows whether the write was taken before
    the reset (applied or not, no log) or after it (refused with cause 4)."""
    side = env.b
    new = int.from_bytes(trial["probe"].data[:4], "little")
    await reenumerate(env, side)
    value = (await bar0(side, PROBE_ENTRY))[0]
    await bar0(side, REG_ERR_CAUSE)
    if trial["taken"] > trial["started"] + 1:
        return "refused"
    return "applied" if value == new and new != old else "not applied"


async def probe_sweep(dut, seed, kind):
    env = await start(dut, seed, watchdog=400_000, rx_gaps=0, tx_pause=0)
    side = env.b
    if kind == "write":
        await side.host.bar0_write(PROBE_ENTRY, [0x0000_0051])
        await env.quiesce()
    outcomes, problems = [], []
    for lead in PROBE_LEADS:
        what = f"{'configuration read' if kind == 'read' else 'BAR0 write'} presented {lead:+d} cycles from the TX release"
        errors = len(env.scoreboard.errors)
        old = side.state.segments[1][7].base_high
        trial = await probe_round(env, kind, lead, what)
        try:
            if kind == "read":
                label = read_label(env, trial, what)
                await reenumerate(env, side)
            else:
                label = await write_label(env, trial, old)
        except AssertionError as error:
            # recorded, and the sweep goes on so that the log shows every offset
            problems.append(str(error))
            label = "failed"
        await check_record(side.peer, 4, side.name, what)
        await check_dropped(env, side.peer, what)
        await clear_errors(side)
        await clear_record(env)
        await env.rearm()
        if len(env.scoreboard.errors) > errors:
            problems.append(f"{what}: " + " | ".join(env.scoreboard.errors[errors:errors + 3]))
        taken = trial["taken"]
        begin, length = trial["reset"]
        outcomes.append((lead, None if taken is None else taken - trial["started"],
                         None if taken is None else taken - begin - length, label))
    env.log.info("%s sweep (lead, RX take minus first completion, RX take minus reset end, outcome): %s", kind, outcomes)
    labels = {row[3] for row in outcomes}
    behind = {label for label in labels if label.startswith("behind") or label in ("applied", "not applied")}
    after = labels & {"after", "refused"}
    assert behind and after, f"the sweep did not reach both sides of the reset: {outcomes}"
    await after_rearm_traffic(env, writes=10, reads=4)
    assert not problems, f"{len(problems)} of {len(outcomes)} rounds failed: " + "; ".join(problems)


@cocotb.test()
@with_context
async def test_config_read_around_initiate_flr_completion(dut):
    """A configuration read of the Command register reaches RX B from ten cycles before to thirty after the first
    Initiate FLR completion starts on TX B, and the model judges each answer. Taken behind the Initiate FLR
    write it is answered once after the reset, with the Completer ID from before it and the register as it was
    before the reset or as the reset left it. Queued on a grant from before the reset and not taken by then,
    the controller never sends it. Sent later, it waits for a new grant and is answered from the reset state."""
    await probe_sweep(dut, "cfg_probe_indigo", "read")


@cocotb.test()
@with_context
async def test_bar0_write_around_initiate_flr_completion(dut):
    """A BAR0 write of a segment base reaches RX B over the same window. Taken behind the Initiate FLR write it
    is applied or discarded without a log, and the base bits, which the reset keeps, are read back against the
    model. Taken after the reset it is refused with cause 4 (Memory Space Enable clear)."""
    await probe_sweep(dut, "bar0_probe_jade", "write")


# PARTIAL BYTE ENABLES ON THE BARS
LANES = (0x1, 0x2, 0x4, 0x8, 0x3, 0xC, 0x5, 0xA, 0x6, 0x9, 0x7, 0xE, 0xB, 0xD, 0x0)
MOVED = {"A": {0: 0xE000_4000, 2: 0x7000_0000, 4: 0x3000_0000_0000},
         "B": {0: 0x41_0000_8000, 2: 0xA000_0000, 4: 0x5000_0000_0000}}


async def write_lanes(side, register, value, masks):
    for be in masks:
        await side.host.cfg_write(register, value, be=be)


@cocotb.test()
@with_context
async def test_bar_writes_with_partial_byte_enables(dut):
    """Configuration writes to the six BAR registers of each side with every byte enable pattern, read back
    against the model, then each BAR moved lane by lane and used for BAR0 and window traffic."""
    env = await start(dut, "bar_lanes_hazel", watchdog=400_000)
    rng = env.rng
    for side in env.sides:
        for register in range(CFG_BAR0, CFG_BAR0 + 0x18, 4):
            for be in LANES:
                value = rng.getrandbits(32)
                await side.host.cfg_write(register, value, be=be)
                seen = await side.host.cfg_read(register)
                want = side.state.cfg_read(register)
                assert seen == want, \
                    f"side {side.name} offset {register:#x}: wrote {value:#010x} with byte enables {be:#x}, read {seen:#x}, model {want:#x}"

    for side in env.sides:
        for bar, base in MOVED[side.name].items():
            register = CFG_BAR0 + 4 * bar
            await write_lanes(side, register, base & 0xFFFFFFFF, (0x6, 0x9))
            await write_lanes(side, register + 4, base >> 32, (0x1, 0x2, 0x4, 0x8))
            low = await side.host.cfg_read(register)
            high = await side.host.cfg_read(register + 4)
            seen = (high << 32 | low) & ~0xF & MASK64
            assert seen == base, f"side {side.name} BAR{bar}: moved to {base:#x} lane by lane, reads {seen:#x}"
            side.host.bars[bar] = base
        ident = (await bar0(side, REG_ID))[0]
        assert ident == BAR0_ID_VALUE, f"side {side.name}: ID {ident:#x} through the moved BAR0"
    await env.quiesce()
    await after_rearm_traffic(env, writes=20, reads=8)


# FAR ERROR COMPLETION AT A REQUESTER EVENT
@cocotb.test()
@with_context
async def test_far_error_completion_at_requester_event(dut):
    """Host A's read ends with a far UR or CA taken on RX B from two cycles before to two after an event of side A
    (link down or FLR): no answer on TX A after the event beyond what may follow it, nothing logged on B, and
    every tag of B free again after re-arm."""
    env = await start(dut, "far_error_garnet", watchdog=600_000, ext_tag=(True, False), rx_gaps=0, tx_pause=0)
    host_side, far = env.a, env.b
    far.mem.latency = 20

    async def round_trip(status, offset, code, gap=None):
        """One read ended by a far error status, released at a set cycle; with gap, side A fails offset cycles
        from the cycle the error is expected on RX B."""
        mark = len(far.mem.requests)
        far.mem.plan(Answer(status=status, hold_after=0))
        handle = host_side.host.window_read(0, place_offset((0, 2), 0x2_0000 + 0x200 * env.rng.randrange(64)), 256)
        await env.wait_for(lambda: len(far.mem.requests) > mark, 4_000, "piece on TX B")
        request = far.mem.requests[mark]
        error = request.planned[-1]
        await env.cycles(40)
        release = env.cycle + 8
        if gap is None:
            await at_cycle(env, release)
            far.mem.release(request)
            taken = await when(env, lambda: getattr(error, "rx_cycle", None) is not None, 400, "far error on RX B")
            return handle, taken - release
        event = release + gap + offset
        for cycle, action in sorted([(release, "release"), (event - 1, "fail")]):
            await at_cycle(env, cycle)
            if action == "release":
                far.mem.release(request)
            else:
                env.fail({host_side: code})
        await env.cycles(200)
        return handle, event, getattr(error, "rx_cycle", None)

    # calibration: release to RX take on a quiet bridge
    handle, gap = await round_trip(CplStatus.UR, 0, None)
    await wait_answers(env, [handle], 2_000, "calibration read")
    assert handle.status == CplStatus.UR and len(handle.completions) == 1, f"calibration read answered {handle.status}"
    await env.quiesce()

    outcomes = []
    for code in (1, 3):
        for offset in range(-2, 3):
            status = CplStatus.UR if offset % 2 else CplStatus.CA
            what = f"{'link down' if code == 1 else 'FLR'} of A at {offset:+d} from the far {status.name}"
            mark = len(host_side.ctrl.tx_log)
            handle, event, taken = await round_trip(status, offset, code, gap)
            sent = tx_completions(host_side, handle.request, mark)
            late = [cycle for cycle, _ in sent if cycle > event + 2]
            if code == 1:
                assert not late, f"{what}: answer on TX A in cycle {late[0]} after the link down in cycle {event}"
            assert len(sent) <= 1, f"{what}: {len(sent)} answers on TX A"
            outcomes.append((offset, None if taken is None else taken - event, len(sent)))
            env.recover(host_side)
            unexpected = (await bar0(far, REG_CNT_UNEXP_CPL))[0]
            assert unexpected == 0, f"{what}: {unexpected} unexpected completions counted on B"
            cause = (await bar0(far, REG_ERR_CAUSE))[0]
            assert cause == 0, f"{what}: ERR_CAUSE {cause:#x} on B"
            await rearm_side(env, host_side, code, what)
    env.log.info("far error sweep (offset, RX take minus event, answers on TX A): %s", outcomes)

    # every tag of B in use at once
    far.mem.answer = Answer(hold_after=0)
    mark = len(far.mem.requests)
    handles = [host_side.host.window_read(0, place_offset((0, 3), 0x3000 + 64 * n), 64) for n in range(32)]
    await env.wait_for(lambda: len(far.mem.requests) - mark >= 32, 8_000, "32 pieces on TX B")
    tags = {request.tag for request in far.mem.requests[mark:]}
    assert len(tags) == 32, f"32 pieces outstanding used tags {sorted(tags)}"
    far.mem.answer = Answer()
    for request in far.mem.requests[mark:]:
        far.mem.release(request)
    await wait_answers(env, handles, 8_000, "reads on every tag")
    assert {answer_kind(handle) for handle in handles} == {"data"}
    await env.quiesce()
    env.check()


# FAR RESET WHILE A TIMED-OUT TAG IS HELD
@cocotb.test()
@with_context
async def test_far_reset_while_timed_out_tags_held(dut):
    """Two reads of host A time out: one quarantines its only tag, the other leaves a second piece orphaned at the
    far completer. Side B then has a link down (CA mode) or hot reset (all-ones mode) while those tags are held.
    After re-arm, reads on every tag and reads of freshly written data return that data."""
    env = await start(dut, "quarantine_reset_pewter", watchdog=500_000, ext_tag=(True, False))
    host_side, far = env.a, env.b
    timeout = 2
    period = timeout * 575
    for code, all_ones in ((1, False), (2, True)):
        what = f"{'link down' if code == 1 else 'hot reset'} of B with tags held after a timeout"
        await env.set_read_timeout(host_side, microseconds=timeout, all_ones=all_ones)
        await env.quiesce()
        mark = len(far.mem.requests)
        far.mem.plan(Answer(drop=True))
        far.mem.plan(Answer(drop=True))
        far.mem.plan(Answer(hold_after=0))
        lone = host_side.host.window_read(0, place_offset((0, 2), 0x5_0000), 256)
        await env.wait_for(lambda: len(far.mem.requests) > mark, 4_000, f"{what}: first piece on TX B")
        split = host_side.host.window_read(0, place_offset((0, 2), 0x5_1000), 1024)
        await env.wait_for(lambda: len(far.mem.requests) - mark >= 3, 4_000, f"{what}: three pieces on TX B")
        await wait_answers(env, [lone, split], 2 * period + 1_000, f"{what}: timed-out reads")
        mode = "ones" if all_ones else "CA"
        kinds = [answer_kind(lone), answer_kind(split)]
        assert kinds == [mode, mode], f"{what}: timed-out reads answered {kinds}, expected {mode}"
        held = far.mem.requests[mark:mark + 3]
        await env.cycles(200)
        assert env.cycle < held[0].cycle + 2 * period, f"{what}: quarantine already over at the event"
        env.fail({far: code})
        await env.cycles(200)
        env.recover(far)
        await rearm_side(env, far, code, what)

        # fresh data at the same addresses, then every tag in use at once
        for offset, size in ((0x5_0000, 256), (0x5_1000, 1024)):
            fresh = bytes(env.rng.getrandbits(8) for _ in range(size))
            for part in range(0, size, 256):
                host_side.host.window_write(0, place_offset((0, 2), offset + part), fresh[part:part + 256])
            again = host_side.host.window_read(0, place_offset((0, 2), offset), size)
            await wait_answers(env, [again], 4_000, f"{what}: read of fresh data")
            assert answer_kind(again) == "data" and bytes(again.data) == fresh, \
                f"{what}: read after re-arm answered {answer_kind(again)} without the data just written"
        far.mem.answer = Answer(hold_after=0)
        mark = len(far.mem.requests)
        handles = [host_side.host.window_read(0, place_offset((0, 3), 0x8000 + 64 * n), 64) for n in range(32)]
        await env.wait_for(lambda: len(far.mem.requests) - mark >= 32, 8_000, f"{what}: 32 pieces on TX B")
        tags = {request.tag for request in far.mem.requests[mark:]}
        assert len(tags) == 32, f"{what}: 32 pieces outstanding used tags {sorted(tags)}"
        far.mem.answer = Answer()
        for request in far.mem.requests[mark:]:
            far.mem.release(request)
        await wait_answers(env, handles, 8_000, f"{what}: reads on every tag")
        assert {answer_kind(handle) for handle in handles} == {"data"}
        await env.quiesce()
    env.check()


# MALFORMED FAR COMPLETION AFTER AN EVENT
def malformed_completion(request):
    """A 64-byte CplD for the first bytes of a piece, sent with one payload beat too many."""
    piece = request.tlp
    cpl = TnbTlp()
    cpl.fmt_type = TlpType.CPL_DATA
    cpl.status = CplStatus.SC
    cpl.completer_id = request.planned[0].completer_id
    cpl.requester_id = piece.requester_id
    cpl.tag = piece.tag
    cpl.byte_count = 4 * piece.length
    cpl.lower_address = piece.address & 0x7F
    cpl.length = 16
    cpl.data = bytearray(range(64))
    return header_dwords(cpl), bytes(cpl.data)


@cocotb.test()
@with_context
async def test_malformed_far_completion_after_event(dut):
    """A 1 KB read of host A has all its far data when side B goes through FLR or link down, with TX A held. The
    read is answered once. After B's reset ends, a CplD for its first piece whose beats disagree with Length is
    logged on B as malformed (cause 1), not as unexpected, and adds no answer."""
    env = await start(dut, "malformed_late_sepia", watchdog=400_000, rx_gaps=0)
    host_side, far = env.a, env.b
    for code in (3, 1):
        what = f"{'FLR' if code == 3 else 'link down'} of B, then a malformed completion"
        mark = len(far.mem.requests)
        host_side.ctrl.tx_pause(1.0)
        handle = host_side.host.window_read(0, place_offset((0, 2), 0x6_0000 + 0x1000 * code), 1024)
        await env.wait_for(lambda: len(far.mem.requests) - mark >= 2 and not far.mem.jobs and all(
            getattr(request.planned[-1], "rx_end", None) is not None for request in far.mem.requests[mark:]),
            4_000, f"{what}: all far data on RX B")
        await env.cycles(100)
        assert not handle.completions, f"{what}: answer left while TX A was held"
        env.fail({far: code})
        await env.cycles(4)
        host_side.ctrl.tx_pause(0.3)
        await wait_answers(env, [handle], BOUND + 200, what)
        kind = answer_kind(handle)
        assert kind in ("CA", "data"), f"{what}: answered {kind}"
        await env.cycles(100)
        env.recover(far)
        await env.cycles(40)
        dwords, payload = malformed_completion(far.mem.requests[mark])
        frame = far.host.send_raw(dwords, payload, payload_beats=2)
        await frame.tx_complete.wait()
        await env.cycles(100)
        await reenumerate(env, far)
        cause = (await bar0(far, REG_ERR_CAUSE))[0]
        malformed = (await bar0(far, REG_CNT_MALFORMED))[0]
        unexpected = (await bar0(far, REG_CNT_UNEXP_CPL))[0]
        assert (cause, malformed, unexpected) == (ERR_VALID | 1, 1, 0), \
            f"{what}: ERR_CAUSE {cause:#x}, CNT_MALFORMED {malformed}, CNT_UNEXP_CPL {unexpected}, expected cause 1 counted once"
        answers = tx_completions(host_side, handle.request)
        assert len(answers) == len(handle.completions), f"{what}: {len(answers)} completions on TX A for one read"
        await clear_errors(far)
        await check_record(host_side, code, "B", what)
        await check_dropped(env, host_side, what)
        await clear_record(env)
        await env.rearm()
    await after_rearm_traffic(env, writes=10, reads=6)


# LOCAL COMPLETION AT AN EVENT OF ITS OWN SIDE
async def local_sweep(dut, seed, code):
    """A configuration read of host B with an event of side B swept over the cycles around the one in which its
    completion is taken by TX B. At most one answer, a configuration read presented as the reset ends completes,
    and after every round 40 local reads in a row all complete."""
    env = await start(dut, seed, watchdog=500_000, rx_gaps=0, tx_pause=0)
    side = env.b
    tlp = side.host.config_tlp(TlpType.CFG_READ_0, CFG_ID)
    result = await side.host.request(tlp)
    gap = header_cycle(side, result) - tlp.rx_cycle
    env.log.info("configuration read answered %d cycles after its header on RX B", gap)
    await env.quiesce()

    outcomes = []
    for offset in range(max(1, gap - 4), gap + 3):
        what = f"{'link down' if code == 1 else 'FLR'} of B {offset - gap:+d} cycles from the answer"
        env.log.info("round: %s", what)
        mark = len(side.ctrl.tx_log)
        tlp = side.host.config_tlp(TlpType.CFG_READ_0, CFG_COMMAND)
        task = cocotb.start_soon(outcome(side.host.request(tlp)))
        taken = await when(env, lambda: getattr(tlp, "rx_cycle", None) is not None, 400, f"{what}: read on RX B")
        await at_cycle(env, taken + offset - 1)
        event = env.cycle + 1
        env.fail({side: code})
        await env.cycles(100)
        sent = tx_completions(side, tlp, mark)
        assert len(sent) <= 1, f"{what}: {len(sent)} completions for one read"
        await task
        env.recover(side)
        first = side.host.config_tlp(TlpType.CFG_READ_0, CFG_ID)
        check = cocotb.start_soon(outcome(side.host.request(first)))
        await env.wait_for(lambda: check.done(), 600, f"{what}: configuration read presented as the reset ended")
        assert check.result() is not None, f"{what}: configuration read after the reset got no completion"
        outcomes.append((offset - gap, [cycle - event for cycle, _ in sent]))
        await rearm_side(env, side, code, what)
        reads = [cocotb.start_soon(side.host.cfg_read(CFG_ID)) for _ in range(40)]
        await env.wait_for(lambda: all(task.done() for task in reads), 4_000, f"{what}: 40 local reads")
    env.log.info("local completion sweep (offset, answer start after event): %s", outcomes)
    await after_rearm_traffic(env, writes=10, reads=6)


@cocotb.test()
@with_context
async def test_local_completion_at_own_link_down(dut):
    """Link down of B from four cycles before to two after its configuration read answer is taken by TX B."""
    await local_sweep(dut, "local_link_russet", 1)


@cocotb.test()
@with_context
async def test_local_completion_at_own_flr(dut):
    """FLR of B from four cycles before to two after its configuration read answer is taken by TX B."""
    await local_sweep(dut, "local_flr_umber", 3)
