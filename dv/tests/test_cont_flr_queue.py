import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.pcie.core.tlp import CplStatus, TlpType
from cocotbext.pcie.core.utils import PcieId

from tb.controller import MAX_UNUSED_GRANTS
from tb.model import CFG_BAR0, CFG_COMMAND, CFG_DEVICE_CONTROL, CFG_ID, CFG_MSIX_CAP, REG_ID, REG_SEG_TABLE, REG_SIDE, REG_WINDOWS
from test_cont import PLACES, Traffic, check_dropped, check_record, clear_errors, clear_record, place_offset, reenumerate, start
from test_cont_corners import bar0_read_tlp, flr_write, outcome, tx_completions
from test_reads import with_context

CONFIG_REGISTERS = (CFG_ID, CFG_COMMAND, CFG_DEVICE_CONTROL, CFG_BAR0, CFG_MSIX_CAP)
BAR0_READS = ((REG_ID, 1), (REG_WINDOWS, 2), (REG_SIDE, 1), (REG_SEG_TABLE[0] + 8 * 2, 2))
ALL_KINDS = ("config", "bar0", "window")
LOCAL_KINDS = ("config", "bar0")
SETTLE_LIMIT = 6_000

STREAM_TAIL = 4  # requests sent after the Initiate FLR completion has started


class GrantWatch:
    """The largest count of unused grants each controller model held, sampled every cycle."""

    def __init__(self, env):
        self.env = env
        self.most = {"A": 0, "B": 0}
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        edge = RisingEdge(self.env.dut.i_clk)
        while True:
            await edge
            for side in self.env.sides:
                self.most[side.name] = max(self.most[side.name], side.ctrl.grants)

    def stop(self):
        self.task.kill()


class Request:
    """One request of the queue and what became of it."""

    def __init__(self, kind, tlp, waiter):
        self.kind = kind
        self.tlp = tlp
        self.waiter = waiter  # a task for configuration and BAR0 reads, a ReadHandle for window reads

    @property
    def finished(self):
        return self.waiter.finished if self.kind == "window" else self.waiter.done()

    @property
    def answered(self):
        if self.kind == "window":
            return not self.waiter.aborted
        return self.waiter.result() is not None


def send_request(env, side, kind, requester):
    rng = env.rng
    host = side.host
    if kind == "window":
        place = rng.choice(PLACES)
        handle = host.window_read(place[0], place_offset(place, rng.randrange(256) * 256), rng.choice((4, 64, 256)),
                                  requester_id=requester)
        return Request(kind, handle.request, handle)
    if kind == "config":
        tlp = host.config_tlp(TlpType.CFG_READ_0, rng.choice(CONFIG_REGISTERS))
    else:
        tlp = bar0_read_tlp(side, *rng.choice(BAR0_READS))
    return Request(kind, tlp, cocotb.start_soon(outcome(host.request(tlp))))


def place_request(request, flr, started):
    """Where a request fell against the Initiate FLR write, from the cycle its header was taken on RX."""
    if getattr(request.tlp, "withdrawn", False):
        return "withdrawn"
    taken = getattr(request.tlp, "rx_cycle", None)
    if taken is None:
        return "never taken"
    if taken < flr.rx_cycle:
        return "ahead"
    return "behind" if taken <= started + 1 else "after"


async def send_behind(env, side, plan, kinds, flr_task, requests, requester, stream):
    """The planned requests one a cycle. With stream, more follow until a few cycles after the Initiate FLR
    completion has started, so that some are queued on grants from before the reset and some wait for the
    grants after it."""
    tail = 0
    while plan or (stream and tail < STREAM_TAIL):
        kind = plan.pop(0) if plan else env.rng.choice(kinds)
        requests.append(send_request(env, side, kind, requester))
        await env.cycles(1)
        if not plan and flr_task.done():
            tail += 1


async def queue_round(env, failed, ahead, behind, hold, traffic, kinds, stream, requester, what):
    """ahead requests, the Initiate FLR write and at least behind requests queued on RX of the failed side, with
    TX of that side held for hold cycles after the write is taken so that the queue builds up behind it. With
    traffic the other host sends window writes and reads toward the failed side meanwhile."""
    flow = Traffic(env, failed.peer, 8, 4) if traffic else None
    mark = len(failed.ctrl.tx_log)
    if hold:
        failed.ctrl.tx_pause(1.0)
    plan = [kinds[number % len(kinds)] for number in range(ahead + behind)]
    env.rng.shuffle(plan)
    requests = []
    for kind in plan[:ahead]:
        requests.append(send_request(env, failed, kind, requester))
        await env.cycles(1)
    flr = flr_write(failed)
    flr_task = cocotb.start_soon(outcome(failed.host.request(flr)))
    await env.cycles(1)
    sender = cocotb.start_soon(send_behind(env, failed, plan[ahead:], kinds, flr_task, requests, requester, stream))
    await env.wait_for(lambda: getattr(flr, "rx_end", None) is not None, 4_000, f"{what}: Initiate FLR write on RX {failed.name}")
    if hold:
        await env.cycles(hold)
        failed.ctrl.tx_pause(0.3)
    await env.wait_for(lambda: flr_task.done(), 4_000, f"{what}: Initiate FLR completion")
    reply = flr_task.result()
    assert reply is not None and reply.status == CplStatus.SC, f"{what}: Initiate FLR write completed with {reply}"
    started = next(cycle for cycle, seen in failed.ctrl.tx_log[mark:] if seen is reply)
    await sender
    await env.wait_for(lambda: all(request.finished for request in requests), SETTLE_LIMIT, f"{what}: every request settled")
    if flow is not None:
        await flow.done()
    # requests sent after the event are answered after the reset, with no host waiting for them
    await env.quiesce()

    # The scoreboard has judged every completion against the model. Here each request must have settled
    # with one answer at most, and a withdrawn one with none.
    tally = {}
    problems = []
    for request in requests:
        place = place_request(request, flr, started)
        sent = tx_completions(failed, request.tlp, mark)
        if request.kind != "window" and len(sent) > 1:
            problems.append(f"{request.tlp.summary()} ({place}): {len(sent)} completions")
        if place == "withdrawn" and sent:
            problems.append(f"{request.tlp.summary()}: withdrawn by the controller and answered in cycle {sent[0][0]}")
        if place == "never taken":
            problems.append(f"{request.tlp.summary()}: neither taken on RX {failed.name} nor withdrawn")
        key = (request.kind, place, "answered" if request.answered or sent else "none")
        tally[key] = tally.get(key, 0) + 1
    return tally, problems


async def queue_sweep(dut, seed, rounds, traffic=False, kinds=ALL_KINDS, stream=True):
    env = await start(dut, seed, watchdog=600_000, ext_tag=(True, True))
    grants = GrantWatch(env)
    tallies, problems = {}, []
    for number, (failed_name, ahead, behind, hold) in enumerate(rounds):
        failed = env.a if failed_name == "A" else env.b
        what = f"side {failed.name}, {ahead} requests ahead and {behind} behind, TX held {hold} cycles"
        errors = len(env.scoreboard.errors)
        # Window reads take a requester ID per round, because the scoreboard keeps a dropped read by Requester ID
        # and tag, and a later request that reused its tag would be taken for its answer.
        requester = PcieId(1, number, 0)
        tally, found = await queue_round(env, failed, ahead, behind, hold, traffic, kinds, stream, requester, what)
        await reenumerate(env, failed)
        await check_record(failed.peer, 4, failed.name, what)
        await check_dropped(env, failed.peer, what)
        await clear_errors(failed)
        await clear_record(env)
        await env.rearm()
        problems += [f"{what}: {text}" for text in found]
        if len(env.scoreboard.errors) > errors:
            problems.append(f"{what}: " + " | ".join(env.scoreboard.errors[errors:errors + 3]))
        env.log.info("%s: %s", what, sorted(tally.items()))
        for key, number in tally.items():
            tallies[key] = tallies.get(key, 0) + number
    await env.quiesce()
    grants.stop()
    env.log.info("requests by kind, place and answer: %s", sorted(tallies.items()))
    env.log.info("most unused grants held: %s", grants.most)
    assert max(grants.most.values()) <= MAX_UNUSED_GRANTS, f"unused grants {grants.most}, more than {MAX_UNUSED_GRANTS}"
    assert not problems, f"{len(problems)} problem(s): " + "; ".join(problems[:12])
    places = {place for _, place, _ in tallies}
    wanted = {"behind", "withdrawn", "after"} if stream else {"behind"}
    assert wanted <= places, f"the queues did not reach every place: {sorted(tallies.items())}"
    env.check()


SHORT_ROUNDS = [(name, ahead, behind, hold) for name in ("B", "A")
                for ahead, behind, hold in ((0, 6, 60), (3, 3, 40), (6, 1, 0), (2, 5, 0))]
LONG_ROUNDS = [(name, ahead, 40, hold) for name in ("A", "B") for ahead, hold in ((4, 120), (0, 20))]


@cocotb.test()
@with_context
async def test_flr_queue_local_requests(dut):
    """Configuration and BAR0 reads queued around the Initiate FLR write of each side: short queues with the
    write at the head, in the middle and at the tail, and TX held or not while they build up, then forty reads
    behind the write, more than the 32 grants, so that the controller withdraws those it queued on older grants
    and the rest wait for the grants issued after the reset."""
    await queue_sweep(dut, "flr_queue_saffron", SHORT_ROUNDS + LONG_ROUNDS, kinds=LOCAL_KINDS)


@cocotb.test()
@with_context
async def test_flr_queue_with_live_traffic(dut):
    """The short queues, window reads among them, while the other host sends window writes and reads toward the
    side that resets, so that its TX carries them around the Initiate FLR completion."""
    await queue_sweep(dut, "flr_queue_umber", SHORT_ROUNDS, traffic=True)


@cocotb.test()
@with_context
async def test_flr_queue_with_window_reads(dut):
    """The short queues with window reads of the resetting host among the configuration and BAR0 reads."""
    await queue_sweep(dut, "flr_queue_ochre", SHORT_ROUNDS)


@cocotb.test()
@with_context
async def test_flr_queue_past_the_grants(dut):
    """Forty reads of all three kinds queued behind the Initiate FLR write of each side with TX held."""
    await queue_sweep(dut, "flr_queue_cinnabar", LONG_ROUNDS)


@cocotb.test()
@with_context
async def test_flr_queue_fixed_queues(dut):
    """The short queues of all three kinds with nothing sent after the planned requests."""
    await queue_sweep(dut, "flr_queue_saffron", SHORT_ROUNDS, stream=False)
