from collections import deque

import cocotb
from cocotb.triggers import RisingEdge

from tb.controller import CREDIT_CLASSES, CREDIT_WIDTH
from tb.env import INITIATED_RESET_CYCLES
from tb.memory import Answer
from tb.model import (
    CFG_DEVICE_CONTROL, COMPLETION_TYPES, DEVCTL_INITIATE_FLR, EVENT_FLR, EVENT_HOT_RESET, EVENT_INITIATE_FLR,
    EVENT_LINK_DOWN, EVENT_STALL, MEMORY_WRITES, MESSAGE_TYPES, REG_STALL_TIMEOUT,
)
from tb.scoreboard import EVENT_LATENCY, PIECE_READS
from test_cont import (
    BOUND, PAGE, answer_kind, check_dropped, clear_record, place_offset, reenumerate, start, wait_answers,
    with_context,
)
from test_credit_return import ENUMERATION_LIMIT, free_credits, port_kind, reenumerate_and_rearm

CYCLES_PER_US = 575
STALL_US = 2
HOLD_CYCLES = 24  # tready stays low this long after an event acted on
ARRIVAL_LIMIT = 6_000
PLACES = ((1, 1), (0, 2))  # window 1 segment 1 above 4 GB, window 0 segment 2 below it
ROUND_PAGES = 32  # pages of one round, the first half for the traffic at the event and the rest for the check
ROUND_SLOTS = 8  # rounds before the pages are used again, within a 1 MB segment of window 0
EVENT_NAMES = {EVENT_LINK_DOWN: "link down", EVENT_HOT_RESET: "hot reset", EVENT_FLR: "FLR",
               EVENT_INITIATE_FLR: "Initiate FLR", EVENT_STALL: "egress stall"}
CLASS_KINDS = {"ph": MEMORY_WRITES, "pd": MEMORY_WRITES, "nph": PIECE_READS, "npd": PIECE_READS,
               "cplh": COMPLETION_TYPES, "cpld": COMPLETION_TYPES}
WIDE = {"ph": 32, "pd": 512, "nph": 32, "npd": 64, "cplh": 64, "cpld": 1024}


# CREDIT WATCH
def header_credits(dword):
    """(header class, data class, data credits) of a TX header from its first DW."""
    fmt, kind = dword >> 29 & 0x7, dword >> 24 & 0x1F
    length = dword & 0x3FF or 1024
    data = (4 * length + 15) // 16 if fmt & 0x2 else 0
    if (fmt, kind) in MEMORY_WRITES or (fmt, kind) in MESSAGE_TYPES:
        return "ph", "pd", data
    if (fmt, kind) in COMPLETION_TYPES:
        return "cplh", "cpld", data
    return "nph", "npd", data


class CreditWatch:
    """Every header taken on each TX, checked against the limit and infinite inputs driven in that cycle, with
    consumed counters of its own cleared by the global reset only. A header taken on a TX whose link then cuts
    it counts as well, because the controller counts it as received. Started after the enumeration, it takes the
    credits of the headers taken so far from the controller models."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.errors = []
        self.consumed = {side.name: dict(side.ctrl.consumed) for side in env.sides}
        self.inside = {"A": False, "B": False}
        self.down = {"A": 0, "B": 0}  # edges the side's link has been down or in hot reset
        self.headers = {"A": 0, "B": 0}
        self.last_header = {"A": 0, "B": 0}  # cycle of the last header taken
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        edge = RisingEdge(self.dut.i_clk)
        while True:
            await edge
            if self.dut.i_rst_n.value.binstr != "1":
                for name in "AB":
                    self.consumed[name] = dict.fromkeys(CREDIT_CLASSES, 0)
                    self.inside[name] = False
                continue
            for name in "AB":
                self.sample(name)

    def sample(self, name):
        prefix = name.lower()
        dut = self.dut
        link = getattr(dut, f"i_{prefix}_link_up").value.binstr == "1"
        hot = getattr(dut, f"i_{prefix}_hot_reset").value.binstr == "1"
        self.down[name] = 0 if link and not hot else self.down[name] + 1
        if self.down[name] > EVENT_LATENCY + 1:
            self.inside[name] = False  # the TLP in flight was cut
        valid = getattr(dut, f"o_{prefix}_tx_tvalid").value.binstr == "1"
        ready = getattr(dut, f"i_{prefix}_tx_tready").value.binstr == "1"
        if not (valid and ready):
            return
        last = getattr(dut, f"o_{prefix}_tx_tlast").value.binstr == "1"
        if not self.inside[name]:
            self.header(name, getattr(dut, f"o_{prefix}_tx_tdata").value.integer & 0xFFFFFFFF)
        self.inside[name] = not last

    def header(self, name, dword):
        cycle = self.env.cycle
        self.headers[name] += 1
        self.last_header[name] = cycle
        prefix = name.lower()
        header_class, data_class, data = header_credits(dword)
        for kind, needed in ((header_class, 1), (data_class, data)):
            if not needed:
                continue
            width = CREDIT_WIDTH[kind]
            consumed = (self.consumed[name][kind] + needed) % (1 << width)
            infinite = getattr(self.dut, f"i_{prefix}_fc_{kind}_infinite").value.binstr == "1"
            limit = getattr(self.dut, f"i_{prefix}_fc_{kind}_limit").value.integer
            if not infinite and (limit - consumed) % (1 << width) > 1 << (width - 1):
                self.errors.append(f"TX {name} cycle {cycle}: header {dword:08x} needs {needed} {kind} credit(s), "
                                   f"limit {limit} consumed before it {self.consumed[name][kind]}")
            self.consumed[name][kind] = consumed

    def check(self, what):
        assert not self.errors, f"{what}: {len(self.errors)} TLP(s) beyond the credit limits, first: {self.errors[0]}"
        for side in self.env.sides:
            assert self.consumed[side.name] == side.ctrl.consumed, \
                (f"{what}: credits of the headers taken on TX {side.name} counted as {self.consumed[side.name]} "
                 f"by the watch and {side.ctrl.consumed} by the controller model")


# TX HOLDS
def release_tx(side):
    side.ctrl.sink.pause = False


def hold_now(side):
    side.ctrl.sink.pause = True
    side.ctrl.tx_bus.tready.value = 0


async def hold_on_header(env, side, kinds, what, limit=ARRIVAL_LIMIT):
    """Drop tready at the end of a TLP, then wait until a header of the class waits on the port behind it."""
    ctrl = side.ctrl
    bus = ctrl.tx_bus
    edge = RisingEdge(ctrl.clock)
    await ctrl.hold_tx_after_tlp(what, limit)
    for _ in range(limit):
        await edge
        if bus.tvalid.value.binstr == "1":
            if port_kind(ctrl) in kinds:
                return
            # another class came first: let it go and wait for the next end of a TLP
            release_tx(side)
            return await hold_on_header(env, side, kinds, what, limit)
    raise AssertionError(f"{what}: no header presented on TX {side.name} within {limit} cycles")


async def hold_after_header(env, side, kinds, what, limit=ARRIVAL_LIMIT):
    """Drop tready right after TX takes the header of a TLP of the class with payload, so its payload waits."""
    ctrl = side.ctrl
    bus = ctrl.tx_bus
    edge = RisingEdge(ctrl.clock)
    inside = bool(ctrl.tx_beats)
    for _ in range(limit):
        await edge
        if bus.tvalid.value.binstr != "1" or bus.tready.value.binstr != "1":
            continue
        last = bus.tlast.value.binstr == "1"
        if not inside and not last:
            if port_kind(ctrl) in kinds:
                hold_now(side)
                return
        inside = not last
    raise AssertionError(f"{what}: no header with payload of the class taken on TX {side.name} within {limit} cycles")


# TRAFFIC OF ONE CLASS
class ClassTraffic:
    """Paced TLPs of one credit class toward the narrow TX until stopped: window writes from the other host for
    posted, window reads of the other host for non-posted (pieces), window reads of the narrow side's own host
    for completions (answers). Sizes fit a window of two data credits when the data class is narrow."""

    def __init__(self, env, narrow, kind, round_number, small, count=200, gap=(3, 10)):
        self.env = env
        self.narrow = narrow
        self.kind = kind
        self.small = small
        self.count = count
        self.gap = gap
        self.base = round_number % ROUND_SLOTS * ROUND_PAGES * PAGE
        self.handles = []
        self.sent = 0
        self.stop = False
        self.task = cocotb.start_soon(self.run())

    @property
    def host_side(self):
        return self.narrow if self.kind.startswith("cpl") else self.narrow.peer

    def size(self):
        rng = self.env.rng
        if self.small:
            return 4 * rng.randint(1, 8)
        return rng.choice((4, 64, 128, 200, 256)) if self.kind.startswith("p") else rng.choice((4, 64, 256, 512))

    async def run(self):
        rng = self.env.rng
        side = self.host_side
        host = side.host
        for number in range(self.count):
            if self.stop or self.env.failed[side.name] or self.env.failed[side.peer.name]:
                return
            place = PLACES[number % len(PLACES)]
            size = self.size()
            offset = place_offset(place, self.base + PAGE * (number % (ROUND_PAGES // 2)) + 4 * rng.randrange(16))
            if self.kind.startswith("p"):
                host.window_write(place[0], offset, bytes(rng.getrandbits(8) for _ in range(size)))
            else:
                self.handles.append(host.window_read(place[0], offset, size))
            self.sent += 1
            await self.env.cycles(rng.randint(*self.gap))

    async def done(self):
        self.stop = True
        await self.task


# ONE ROUND
class Round:
    """One event of the narrow side at one moment of its class's traffic, then re-enumeration, re-arm and a check
    that every class flows on both TXs."""

    def __init__(self, env, watch, narrow, kind, number, small):
        self.env = env
        self.watch = watch
        self.narrow = narrow
        self.live = narrow.peer
        self.kind = kind
        self.number = number
        self.small = small
        self.kinds = CLASS_KINDS[kind]

    async def run(self, code, moment, delay=0):
        env = self.env
        narrow = self.narrow
        what = (f"round {self.number}: {self.kind} window on TX {narrow.name}, {EVENT_NAMES[code]} of side "
                f"{narrow.name} with {moment}" + (f" (event {delay} cycles after the credit return)"
                                                  if moment == "granted" else ""))
        env.log.info("%s", what)
        narrow.ctrl.tx_pause(0)
        if code == EVENT_STALL:
            await narrow.host.bar0_write(REG_STALL_TIMEOUT, [STALL_US])
            await env.quiesce()
        traffic = ClassTraffic(env, narrow, self.kind, self.number, self.small)
        await env.wait_for(lambda: traffic.sent >= 4, ARRIVAL_LIMIT, f"{what}: first TLPs of the class")

        if code == EVENT_STALL:
            await self.stall(traffic, moment, what)
        elif code == EVENT_INITIATE_FLR:
            await self.initiate_flr(traffic, moment, delay, what)
        else:
            await self.input_event(traffic, code, moment, delay, what)

        await self.recover(code, what)
        await self.flows(what)
        self.watch.check(what)

    # MOMENTS
    async def reach(self, traffic, moment, what):
        """Bring the narrow TX to the moment; for granted, hold every credit return so the class runs dry."""
        env = self.env
        narrow = self.narrow
        if moment == "port":
            await hold_on_header(env, narrow, self.kinds, what)
        elif moment == "payload":
            await hold_after_header(env, narrow, self.kinds, what)
        elif moment == "granted":
            narrow.ctrl.hold_credits()
            await env.cycles(150)
        elif moment == "idle":
            await traffic.done()
            await env.quiesce()
        else:
            raise ValueError(moment)

    async def input_event(self, traffic, code, moment, delay, what):
        env = self.env
        narrow = self.narrow
        await self.reach(traffic, moment, what)
        traffic.stop = True
        if moment == "granted":
            narrow.ctrl.release_credits()
            await env.cycles(delay)
        event = env.cycle + 1
        env.fail({narrow: code})
        await env.cycles(EVENT_LATENCY + HOLD_CYCLES)
        if moment == "granted":
            env.log.info("%s: last header on TX %s %d cycles from the edge that sampled the event input", what,
                         narrow.name, self.watch.last_header[narrow.name] - event)
        release_tx(narrow)
        await traffic.task
        await self.live_answered(traffic, what, event)
        await env.cycles(200)
        env.recover(narrow)

    async def initiate_flr(self, traffic, moment, delay, what):
        """Host of the narrow side writes Initiate FLR with the moment set up; its completion starts the reset."""
        env = self.env
        narrow = self.narrow
        await self.reach(traffic, moment, what)
        await traffic.done()
        await env.wait_for(lambda: narrow.ctrl.rx_idle() and self.live.ctrl.rx_idle(), ARRIVAL_LIMIT,
                           f"{what}: both RX drained before the Initiate FLR write")
        control = narrow.state.device_control | DEVCTL_INITIATE_FLR
        write = cocotb.start_soon(narrow.host.cfg_write(CFG_DEVICE_CONTROL, control))
        await env.cycles(HOLD_CYCLES)
        if moment == "granted":
            narrow.ctrl.release_credits()
        release_tx(narrow)
        await env.wait_for(write.done, ARRIVAL_LIMIT, f"{what}: completion of the Initiate FLR write")
        completion = write.result()
        assert completion.status == 0, f"{what}: Initiate FLR write completed with status {completion.status}"
        await self.live_answered(traffic, what, completion.offered)
        await env.cycles(INITIATED_RESET_CYCLES + 100)

    async def stall(self, traffic, moment, what):
        """The narrow TX held on the port, in a payload, or starved of credit until the stall event."""
        env = self.env
        narrow = self.narrow
        if moment == "starved":
            narrow.ctrl.hold_credits()
            await env.cycles(150)
        else:
            await self.reach(traffic, moment, what)
        await traffic.done()
        await env.wait_for(lambda: self.live.ctrl.rx_idle(), ARRIVAL_LIMIT, f"{what}: RX {self.live.name} drained")
        await env.cycles(60)
        stalled_from = self.watch.last_header[narrow.name]
        earliest = stalled_from + STALL_US * CYCLES_PER_US
        latest = earliest + CYCLES_PER_US
        assert env.cycle < earliest - 50, \
            f"{what}: stimulus: TX {narrow.name} quiet from cycle {stalled_from}, too late to place the stall event"
        await env.cycles(earliest - env.cycle)
        assert self.watch.last_header[narrow.name] == stalled_from, \
            f"{what}: stimulus: TX {narrow.name} took a header in cycle {self.watch.last_header[narrow.name]}"
        follow = 1 if moment == "starved" else env.held_port(narrow)[1]
        env.stall_event(narrow, latest, follow=follow)
        env.model.cont.pending = True
        await env.cycles(latest - env.cycle + 1)
        env.model.now = env.cycle
        env.model.cont.pending = False
        env.model.cont.unannounced_reset()
        await env.cycles(HOLD_CYCLES)
        if moment == "starved":
            narrow.ctrl.release_credits()
        release_tx(narrow)
        await self.live_answered(traffic, what, latest)
        await env.cycles(200)

    async def live_answered(self, traffic, what, event):
        """The live host's reads of the round are all answered, those outstanding at the event within the bound."""
        env = self.env
        if traffic.host_side is not self.live:
            return
        await wait_answers(env, traffic.handles, 2 * BOUND, f"{what}: reads of host {self.live.name}")
        outstanding = [handle for handle in traffic.handles if getattr(handle.request, "rx_cycle", event) < event]
        late = [handle for handle in outstanding
                if max(completion.offered for completion in handle.completions) > event + BOUND]
        assert not late, (f"{what}: {len(late)} of {len(outstanding)} read(s) of host {self.live.name} outstanding "
                          f"at the event in cycle {event} answered more than {BOUND} cycles after it")

    # RECOVERY AND FLOW
    async def recover(self, code, what):
        self.narrow.ctrl.release_credits()
        await reenumerate_and_rearm(self.env, self.narrow, what)

    async def flows(self, what):
        """Writes and reads both ways after re-arm, each one delivered or answered with data."""
        env = self.env
        rng = env.rng
        base = (self.number % ROUND_SLOTS * ROUND_PAGES + ROUND_PAGES // 2) * PAGE
        handles = []
        for number in range(6):
            for side in env.sides:
                narrow_bound = side.peer is self.narrow and self.kind in ("pd",)
                size = 4 * rng.randint(1, 8) if narrow_bound else rng.choice((4, 64, 256))
                place = PLACES[number % 2]
                side.host.window_write(place[0], place_offset(place, base + PAGE * number),
                                       bytes(rng.getrandbits(8) for _ in range(size)))
                small = side is self.narrow and self.kind == "cpld"
                size = 4 * rng.randint(1, 8) if small else rng.choice((4, 64, 512))
                handles.append(side.host.window_read(place[0], place_offset(place, base + PAGE * (number + 6)), size))
            await env.cycles(rng.randint(4, 12))
        try:
            await wait_answers(env, handles, ARRIVAL_LIMIT, f"{what}: reads after re-arm")
        except AssertionError as error:
            raise AssertionError(f"{error}, with {free_credits(env.a)} free on TX A and {free_credits(env.b)} on "
                                 f"TX B") from None
        kinds = {answer_kind(handle) for handle in handles}
        assert kinds == {"data"}, f"{what}: reads after re-arm answered {kinds}"
        await env.quiesce(ARRIVAL_LIMIT)
        env.check()


async def class_rounds(dut, seed, narrow_name, kind, window, rounds, small=False, extra=None):
    """Every credit class checked on both TXs, one class narrowed to window on TX narrow_name, then the rounds."""
    credits = {name: dict(WIDE, infinite=False) for name in "AB"}
    credits[narrow_name][kind] = window
    for name, limits in (extra or {}).items():
        credits[name].update(limits)
    env = await start(dut, seed, watchdog=2_000_000, tx_pause=0.0, credits=credits)
    watch = CreditWatch(env)
    narrow = env.side(narrow_name)
    for number, (code, moment, delay) in enumerate(rounds, start=1):
        await Round(env, watch, narrow, kind, number, small).run(code, moment, delay)
    env.log.info("credit watch: %d headers on TX A, %d on TX B", watch.headers["A"], watch.headers["B"])
    watch.check("end of the rounds")


# Each event at each moment it has: a header waiting on the port, a payload held behind a taken header, a TLP
# let through by a credit returned 4 to 6 cycles before the event, and nothing in flight. A stall needs a TLP waiting, so its moments are the
# held port, the held payload and credit starvation.
ROUNDS_WITH_PAYLOAD = (
    (EVENT_LINK_DOWN, "port", 0), (EVENT_HOT_RESET, "payload", 0), (EVENT_FLR, "granted", 5),
    (EVENT_INITIATE_FLR, "port", 0), (EVENT_STALL, "port", 0), (EVENT_LINK_DOWN, "granted", 6),
    (EVENT_HOT_RESET, "idle", 0), (EVENT_FLR, "payload", 0), (EVENT_STALL, "starved", 0),
    (EVENT_INITIATE_FLR, "granted", 0), (EVENT_LINK_DOWN, "payload", 0), (EVENT_HOT_RESET, "granted", 4),
    (EVENT_FLR, "port", 0), (EVENT_STALL, "payload", 0), (EVENT_INITIATE_FLR, "idle", 0),
)
ROUNDS_WITHOUT_PAYLOAD = tuple((code, "port" if moment == "payload" else moment, delay)
                               for code, moment, delay in ROUNDS_WITH_PAYLOAD)


@cocotb.test()
@with_context
async def test_posted_header_window_one_each_event(dut):
    """One posted header credit on TX B, writes from host A, every event of side B at each moment."""
    await class_rounds(dut, "posted_header_lapis", "B", "ph", 1, ROUNDS_WITH_PAYLOAD)


@cocotb.test()
@with_context
async def test_posted_data_window_two_each_event(dut):
    """Two posted data credits on TX A, writes of 1 to 8 DWs from host B, every event of side A at each moment."""
    await class_rounds(dut, "posted_data_heron", "A", "pd", 2, ROUNDS_WITH_PAYLOAD, small=True)


@cocotb.test()
@with_context
async def test_np_header_window_one_each_event(dut):
    """One non-posted header credit on TX A, pieces of host B's reads, every event of side A at each moment."""
    await class_rounds(dut, "np_header_quartz", "A", "nph", 1, ROUNDS_WITHOUT_PAYLOAD)


@cocotb.test()
@with_context
async def test_np_data_window_zero_each_event(dut):
    """No non-posted data credit and two header credits on TX B. Pieces carry no data, so they need none
    (Flow control), and they keep flowing through every event of side B."""
    await class_rounds(dut, "np_data_marten", "B", "npd", 0, ROUNDS_WITHOUT_PAYLOAD, extra={"B": {"nph": 2}})


@cocotb.test()
@with_context
async def test_completion_header_window_one_each_event(dut):
    """One completion header credit on TX B, answers to host B's reads, every event of side B at each moment."""
    await class_rounds(dut, "cpl_header_walrus", "B", "cplh", 1, ROUNDS_WITH_PAYLOAD)


@cocotb.test()
@with_context
async def test_completion_data_window_two_each_event(dut):
    """Two completion data credits on TX A, answers to host A's reads of 1 to 8 DWs, every event of side A at each
    moment."""
    await class_rounds(dut, "cpl_data_ibis", "A", "cpld", 2, ROUNDS_WITH_PAYLOAD, small=True)


# The one credit that lets the waiting TLP out comes back 2 to 9 cycles before the link goes down, the hot reset
# comes or the FLR begins. Its header reaches the port about six cycles after the return, so the TLP is granted, presented
# or taken around the cycle the event is acted on.
RETURN_SWEEP = tuple((code, "granted", delay) for code in (EVENT_LINK_DOWN, EVENT_HOT_RESET, EVENT_FLR)
                     for delay in range(2, 10))


@cocotb.test()
@with_context
async def test_posted_header_credit_return_sweep(dut):
    """One posted header credit on TX B and writes from host A waiting for it: the credit comes back 2 to 9 cycles
    before a link down, hot reset or FLR of side B."""
    await class_rounds(dut, "posted_return_sweep_tern", "B", "ph", 1, RETURN_SWEEP)


@cocotb.test()
@with_context
async def test_np_header_credit_return_sweep(dut):
    """The same with one non-posted header credit on TX A and pieces of host B's reads waiting for it."""
    await class_rounds(dut, "np_return_sweep_grebe", "A", "nph", 1, RETURN_SWEEP)


@cocotb.test()
@with_context
async def test_completion_header_credit_return_sweep(dut):
    """The same with one completion header credit on TX B and answers to host B's reads waiting for it."""
    await class_rounds(dut, "cpl_return_sweep_shrike", "B", "cplh", 1, RETURN_SWEEP)


# STARVED CLASSES
def window_writes(env, source, count, base, sizes=(64, 128, 256)):
    """Window writes from host source, one page each, all queued at once."""
    rng = env.rng
    for number in range(count):
        place = PLACES[number % 2]
        source.host.window_write(place[0], place_offset(place, base + PAGE * number),
                                 bytes(rng.getrandbits(8) for _ in range(rng.choice(sizes))))


def window_reads(env, source, count, base, size=512, **fields):
    return [source.host.window_read(PLACES[number % 2][0], place_offset(PLACES[number % 2], base + PAGE * number),
                                    size, **fields) for number in range(count)]


def writes_taken(side, mark):
    return sum(tlp is not None and (tlp.fmt, tlp.type) in MEMORY_WRITES for _, tlp in side.ctrl.tx_log[mark:])


def pieces_taken(side, mark):
    return sum(tlp is not None and (tlp.fmt, tlp.type) in PIECE_READS for _, tlp in side.ctrl.tx_log[mark:])


@cocotb.test()
@with_context
async def test_writes_drain_with_zero_posted_while_reads_wait(dut):
    """TX B starts with no posted and no non-posted header credit. Host A sends 12 reads and then 24 writes toward
    B, and host B reads A's memory, so its answers wait behind the writes. Posted credit returns with non-posted
    still at zero: every write leaves on TX B and no piece does (Ordering, posted writes pass reads and
    completions that wait for credit), and the answers follow. Then non-posted credit returns and every read is
    answered with data."""
    env = await start(dut, "zero_posted_osprey", watchdog=400_000, tx_pause=0.0,
                      credits={name: dict(WIDE, infinite=False, **({"ph": 0, "nph": 0} if name == "B" else {}))
                               for name in "AB"})
    watch = CreditWatch(env)
    what = "posted and non-posted header credit zero on TX B"
    mark = len(env.b.ctrl.tx_log)
    far_reads = window_reads(env, env.a, 12, 0)
    await env.cycles(40)
    window_writes(env, env.a, 24, 16 * PAGE)
    own_reads = window_reads(env, env.b, 6, 48 * PAGE, size=256)
    await env.wait_for(lambda: env.a.ctrl.rx_idle() and env.b.ctrl.rx_idle(), ARRIVAL_LIMIT, f"{what}: both RX drained")
    await env.cycles(1_000)
    assert writes_taken(env.b, mark) == 0 and pieces_taken(env.b, mark) == 0, \
        f"{what}: {writes_taken(env.b, mark)} write(s) and {pieces_taken(env.b, mark)} piece(s) left TX B with no credit"
    assert not any(handle.completions for handle in own_reads), f"{what}: an answer passed the writes it waits for"

    env.b.ctrl.set_credits(ph=2)
    await env.wait_for(lambda: writes_taken(env.b, mark) >= 24, ARRIVAL_LIMIT,
                       f"{what}: 24 writes on TX B after two posted header credits came back")
    await wait_answers(env, own_reads, ARRIVAL_LIMIT, f"{what}: host B's reads behind the writes")
    assert pieces_taken(env.b, mark) == 0, f"{what}: a piece left TX B with no non-posted credit"
    assert not any(handle.completions for handle in far_reads), f"{what}: host A's read answered with no piece sent"

    env.b.ctrl.set_credits(nph=1)
    await wait_answers(env, far_reads, ARRIVAL_LIMIT, f"{what}: host A's reads once one non-posted credit came back")
    kinds = {answer_kind(handle) for handle in far_reads + own_reads}
    assert kinds == {"data"}, f"{what}: reads answered {kinds}"
    await env.quiesce()
    env.check()
    watch.check(what)


@cocotb.test()
@with_context
async def test_credits_in_one_large_step_after_long_stall(dut):
    """Host A writes and reads toward B and host B reads A's memory while the far side of TX B returns no credit
    for 10,000 cycles. Then every class of TX B gets a window of half its counter range (2,048 header credits,
    32,768 data credits) in one cycle, the largest that the rule of Flow control admits. Everything drains with
    no TLP beyond the limits, and the traffic goes on with that window."""
    env = await start(dut, "large_step_kestrel", watchdog=600_000, tx_pause=0.0,
                      credits={name: dict(WIDE, infinite=False) for name in "AB"})
    watch = CreditWatch(env)
    what = "TX B credit held for 10,000 cycles, then half the counter range"
    ctrl = env.b.ctrl
    ctrl.hold_credits()
    window_writes(env, env.a, 40, 0, sizes=(4, 64, 256))
    far_reads = window_reads(env, env.a, 40, 40 * PAGE)
    own_reads = window_reads(env, env.b, 24, 96 * PAGE, size=1024)
    await env.cycles(10_000)
    stuck = ctrl.tx_log[-1][0] if ctrl.tx_log else 0
    assert env.cycle - stuck > 5_000, f"{what}: stimulus: TX B still took TLPs in cycle {stuck}"

    ctrl.held = False
    ctrl.held_returns = []
    ctrl.set_credits(ph=2048, pd=32768, nph=2048, npd=32768, cplh=2048, cpld=32768)
    await wait_answers(env, far_reads + own_reads, ARRIVAL_LIMIT, f"{what}: reads once the credit came back")
    kinds = {answer_kind(handle) for handle in far_reads + own_reads}
    assert kinds == {"data"}, f"{what}: reads answered {kinds}"
    window_writes(env, env.a, 40, 128 * PAGE, sizes=(4, 256))
    more = window_reads(env, env.b, 16, 168 * PAGE, size=1024) + window_reads(env, env.a, 16, 192 * PAGE)
    await wait_answers(env, more, ARRIVAL_LIMIT, f"{what}: reads with the wide window")
    await env.quiesce()
    env.check()
    watch.check(what)


STARVED_WINDOW = 2  # header credits of each class in the test of an event while the other TX is starved


async def other_side_round(env, watch, starved, code, number):
    """The far side of TX starved returns no credit, its header windows are used up, and traffic of every class
    from both hosts waits for it. Then an event of the other side, the credit comes back, the failed side is
    enumerated again, and both arm."""
    failed = starved.peer
    what = f"round {number}: TX {starved.name} starved, {EVENT_NAMES[code]} of side {failed.name}"
    env.log.info("%s", what)
    base = number % ROUND_SLOTS * ROUND_PAGES * PAGE
    ctrl = starved.ctrl
    ctrl.hold_credits()
    mark = len(ctrl.tx_log)
    window_writes(env, failed, STARVED_WINDOW, base + 16 * PAGE, sizes=(64,))
    filler = (window_reads(env, failed, STARVED_WINDOW, base + 18 * PAGE, size=64)
              + window_reads(env, starved, STARVED_WINDOW, base + 20 * PAGE, size=64))
    await wait_answers(env, filler, ARRIVAL_LIMIT, f"{what}: reads that use up the header windows of TX {starved.name}")
    await env.wait_for(lambda: writes_taken(starved, mark) >= STARVED_WINDOW, ARRIVAL_LIMIT,
                       f"{what}: writes that use up the posted header window of TX {starved.name}")
    window_writes(env, failed, 8, base)
    far_reads = window_reads(env, failed, 4, base + 8 * PAGE, size=256)
    own_reads = window_reads(env, starved, 4, base + 12 * PAGE, size=256)
    await env.wait_for(lambda: env.a.ctrl.rx_idle() and env.b.ctrl.rx_idle() and not failed.mem.jobs,
                       ARRIVAL_LIMIT, f"{what}: both RX drained")
    await env.cycles(300)
    if code == EVENT_INITIATE_FLR:
        control = failed.state.device_control | DEVCTL_INITIATE_FLR
        completion = await failed.host.cfg_write(CFG_DEVICE_CONTROL, control)
        assert completion.status == 0, f"{what}: Initiate FLR write completed with status {completion.status}"
        await env.cycles(INITIATED_RESET_CYCLES + 100)
    else:
        env.fail({failed: code})
        await env.cycles(300)
        env.recover(failed)
    assert not any(handle.completions for handle in own_reads), \
        f"{what}: host {starved.name}'s read answered on TX {starved.name} with no credit"
    released = env.cycle
    ctrl.release_credits()
    await wait_answers(env, own_reads, 2 * BOUND,
                       f"{what}: host {starved.name}'s reads once TX {starved.name} has credit again")
    slowest = max(max(completion.offered for completion in handle.completions) for handle in own_reads) - released
    env.log.info("%s: host %s's reads answered by %d cycles after the credit came back", what, starved.name, slowest)
    kinds = {answer_kind(handle) for handle in own_reads}
    mode = "ones" if starved.state.all_ones else "CA"
    assert kinds == {mode}, f"{what}: host {starved.name}'s reads answered {kinds}, expected {mode} for each"
    assert not any(handle.completions for handle in far_reads), f"{what}: a read of the failed side answered"
    await reenumerate_and_rearm(env, failed, what)
    handles = window_reads(env, env.a, 4, base + 20 * PAGE) + window_reads(env, env.b, 4, base + 24 * PAGE)
    window_writes(env, env.a, 2, base + 28 * PAGE)
    window_writes(env, env.b, 2, base + 30 * PAGE)
    await wait_answers(env, handles, ARRIVAL_LIMIT, f"{what}: reads after re-arm")
    assert {answer_kind(handle) for handle in handles} == {"data"}, f"{what}: reads after re-arm not answered with data"
    await env.quiesce()
    env.check()
    watch.check(what)


@cocotb.test()
@with_context
async def test_other_side_event_while_tx_starved(dut):
    """TX B and then TX A held at zero credit in every class, with writes and reads of both hosts waiting, and a
    link down, hot reset, FLR or Initiate FLR of the other side. The starved side's reads get one synthesized
    answer each once its credit comes back, nothing from before the event reaches the failed side, and every
    class flows after re-arm."""
    narrow = dict(WIDE, infinite=False, ph=STARVED_WINDOW, nph=STARVED_WINDOW, cplh=STARVED_WINDOW)
    env = await start(dut, "starved_other_puffin", watchdog=1_000_000, tx_pause=0.0,
                      credits={name: dict(narrow) for name in "AB"})
    watch = CreditWatch(env)
    rounds = ((env.b, EVENT_LINK_DOWN), (env.b, EVENT_HOT_RESET), (env.b, EVENT_FLR), (env.b, EVENT_INITIATE_FLR),
              (env.a, EVENT_LINK_DOWN), (env.a, EVENT_FLR), (env.a, EVENT_INITIATE_FLR), (env.a, EVENT_HOT_RESET))
    for number, (starved, code) in enumerate(rounds, start=1):
        await other_side_round(env, watch, starved, code, number)


async def bound_round(env, watch, all_ones, what):
    """Host A's reads wait at every stage when link B goes down: pieces held by non-posted credit on TX B, pieces
    at a slow far completer, and answers whose data has arrived behind host B's writes, which no posted credit
    lets out of TX A. Every one is answered within the bound, which holds because TX A is ready and has
    completion credit."""
    await env.set_read_timeout(env.a, all_ones=all_ones)
    a, b = env.a, env.b
    b.ctrl.hold_credits()
    base = 0
    window_writes(env, b, 8, base)
    await env.wait_for(lambda: b.ctrl.rx_idle(), ARRIVAL_LIMIT, f"{what}: host B's writes taken")
    b.mem.plan(Answer(latency=20_000), count=3)
    reads = window_reads(env, a, 24, base + 8 * PAGE)
    await env.wait_for(lambda: a.ctrl.rx_idle(), ARRIVAL_LIMIT, f"{what}: host A's reads taken")
    await env.wait_for(lambda: sum(job.finished is not None for job in b.mem.requests) >= 3, ARRIVAL_LIMIT,
                       f"{what}: far completions of the first pieces")
    await env.cycles(300)
    assert not any(handle.completions for handle in reads), f"{what}: stimulus: a read answered before the event"
    event = env.cycle + 1
    env.fail({b: EVENT_LINK_DOWN})
    await wait_answers(env, reads, 2 * BOUND, f"{what}: host A's reads")
    slowest = max(max(completion.offered for completion in handle.completions) for handle in reads) - event
    env.log.info("%s: %d reads answered by %d cycles after the link down", what, len(reads), slowest)
    assert slowest <= BOUND, f"{what}: the last of {len(reads)} reads answered {slowest} cycles after the link down"
    kinds = {answer_kind(handle) for handle in reads}
    assert kinds == {"ones" if all_ones else "CA"}, f"{what}: reads answered {kinds}"
    await env.cycles(200)
    b.ctrl.release_credits()
    env.recover(b)
    await reenumerate(env, b)
    await check_dropped(env, a, what)
    await clear_record(env)
    await env.rearm()
    a.ctrl.set_credits(ph=WIDE["ph"])
    handles = window_reads(env, a, 4, base + 40 * PAGE) + window_reads(env, b, 4, base + 48 * PAGE)
    window_writes(env, b, 4, base + 56 * PAGE)
    await wait_answers(env, handles, ARRIVAL_LIMIT, f"{what}: reads after re-arm")
    await env.quiesce()
    env.check()
    watch.check(what)


async def bound_case(dut, seed, all_ones):
    credits = {name: dict(WIDE, infinite=False) for name in "AB"}
    credits["A"]["ph"] = 0
    credits["B"]["nph"] = 6
    env = await start(dut, seed, watchdog=600_000, tx_pause=0.0, credits=credits)
    watch = CreditWatch(env)
    mode = "all-ones" if all_ones else "Completer Abort"
    await bound_round(env, watch, all_ones, f"link down of B, TX A with no posted credit, host A in {mode} mode")


@cocotb.test()
@with_context
async def test_bound_after_link_down_live_tx_posted_starved_ca(dut):
    """The 1,000-cycle figure of Containment, Bound, with TX A at zero posted header credit and tready high:
    host A's 24 reads of 512 bytes outstanding at every stage when link B goes down, in Completer Abort mode."""
    await bound_case(dut, "bound_starved_plover", False)


@cocotb.test()
@with_context
async def test_bound_after_link_down_live_tx_posted_starved_all_ones(dut):
    """The same in all-ones mode."""
    await bound_case(dut, "bound_starved_curlew", True)


@cocotb.test()
@with_context
async def test_consumed_counters_wrap_then_link_down(dut):
    """Host A streams 256-byte writes toward B until TX B has taken more than 4,096 headers and 65,536 posted data
    credits, so both consumed counters of the class have wrapped, then side B's link goes down in the stream.
    Every write is checked against the limits across the wrap, and after re-arm writes and reads flow both ways."""
    env = await start(dut, "counter_wrap_gannet", watchdog=400_000, tx_pause=0.0, rx_gaps=0.0,
                      credits={name: dict(WIDE, infinite=False) for name in "AB"})
    watch = CreditWatch(env)
    what = "posted counters of TX B past their wrap, then link down of B"
    rng = env.rng
    place = PLACES[0]
    mark = watch.headers["B"]
    target = 4_200

    async def stream():
        number = 0
        while not env.failed["B"]:
            if len(env.a.ctrl.rx_waiting) < 8:
                env.a.host.window_write(place[0], place_offset(place, PAGE * (number % 16)),
                                        bytes(rng.getrandbits(8) for _ in range(256)))
                number += 1
            await env.cycles(1)

    task = cocotb.start_soon(stream())
    await env.wait_for(lambda: watch.headers["B"] - mark >= target, 60_000, f"{what}: {target} writes on TX B")
    assert watch.consumed["B"]["ph"] < watch.headers["B"] - mark and watch.consumed["B"]["pd"] < 16 * target, \
        f"{what}: stimulus: consumed counters {watch.consumed['B']} have not wrapped"
    env.fail({env.b: EVENT_LINK_DOWN})
    await task
    await env.cycles(200)
    env.recover(env.b)
    await reenumerate(env, env.b)
    await check_dropped(env, env.a, what)
    await clear_record(env)
    await env.rearm()
    handles = window_reads(env, env.a, 8, 32 * PAGE) + window_reads(env, env.b, 8, 48 * PAGE)
    window_writes(env, env.a, 40, 64 * PAGE, sizes=(4, 256))
    window_writes(env, env.b, 8, 128 * PAGE)
    await wait_answers(env, handles, ARRIVAL_LIMIT, f"{what}: reads after re-arm")
    assert {answer_kind(handle) for handle in handles} == {"data"}, f"{what}: reads after re-arm not answered with data"
    await env.quiesce()
    env.check()
    watch.check(what)


# NON-POSTED GRANT AFTER EVENTS
ALL_ONES_GRANTS = 11  # unused grants at rest in all-ones mode at Max_Payload_Size 256 (Flow control)
OLD_GRANT_USES = 40  # configuration reads that use up the grants issued before ALL_ONES was set


async def grants_at_rest(env, side, what):
    await env.quiesce()
    await env.cycles(100)
    assert side.ctrl.grants == ALL_ONES_GRANTS, \
        (f"{what}: host {side.name} holds {side.ctrl.grants} unused grants at rest in all-ones mode, the answer budget "
         f"gives {ALL_ONES_GRANTS} at Max_Payload_Size 256")


async def all_ones_again(env, side):
    """ALL_ONES set, and the grants issued before it used, so the budget alone decides the grants."""
    await env.set_read_timeout(side, all_ones=True)
    for _ in range(OLD_GRANT_USES):
        await side.host.cfg_read(0)


@cocotb.test()
@with_context
async def test_all_ones_grants_after_events(dut):
    """Host A in all-ones mode holds 11 unused grants at rest. Its reads of 4 KB, 512 and 64 bytes wait at a slow
    far completer, for non-posted credit on TX B and for their answers when side B or side A goes through each
    event. After every recovery and re-arm host A again holds exactly 11 unused grants at rest, so no read of
    the event left its cost in the answer budget."""
    credits = {name: dict(WIDE, infinite=False) for name in "AB"}
    credits["B"]["nph"] = 8
    env = await start(dut, "grant_budget_avocet", watchdog=1_000_000, tx_pause=0.0, credits=credits)
    watch = CreditWatch(env)
    a, b = env.a, env.b
    await all_ones_again(env, a)
    await grants_at_rest(env, a, "before the events")
    rounds = ((b, EVENT_LINK_DOWN), (b, EVENT_HOT_RESET), (b, EVENT_FLR), (b, EVENT_INITIATE_FLR), (a, EVENT_LINK_DOWN),
              (a, EVENT_FLR), (a, EVENT_INITIATE_FLR), (a, EVENT_HOT_RESET))
    for number, (failed, code) in enumerate(rounds, start=1):
        what = f"round {number}: {EVENT_NAMES[code]} of side {failed.name} with host A's reads waiting"
        env.log.info("%s", what)
        base = number % ROUND_SLOTS * ROUND_PAGES * PAGE
        b.mem.plan(Answer(latency=2_000), count=3)
        b.ctrl.hold_credits()
        reads = []
        for index, size in enumerate((4096, 512, 64, 4096, 512, 64, 4096, 512, 64, 4096, 512, 64)):
            place = PLACES[index % 2]
            reads.append(a.host.window_read(place[0], place_offset(place, base + PAGE * index), size))
        await env.wait_for(lambda: a.ctrl.rx_idle(), ARRIVAL_LIMIT, f"{what}: host A's reads taken")
        await env.cycles(200)
        if code == EVENT_INITIATE_FLR:
            control = failed.state.device_control | DEVCTL_INITIATE_FLR
            await failed.host.cfg_write(CFG_DEVICE_CONTROL, control)
            await env.cycles(INITIATED_RESET_CYCLES + 100)
            b.ctrl.release_credits()
        else:
            env.fail({failed: code})
            await env.cycles(300)
            b.ctrl.release_credits()
            env.recover(failed)
        if failed is b:
            await wait_answers(env, reads, 2 * BOUND, f"{what}: host A's reads")
            kinds = {answer_kind(handle) for handle in reads}
            assert kinds <= {"ones", "data"}, f"{what}: host A's reads answered {kinds}"
        await reenumerate(env, failed)
        if failed is a:
            await all_ones_again(env, a)
        await check_dropped(env, b if failed is a else a, what)
        await clear_record(env)
        await env.rearm()
        await grants_at_rest(env, a, what)
    env.check()
    watch.check("end of the rounds")


# STALL WITH ONE CLASS NEVER RETURNED
class ClassHold:
    """The far side of a TX keeps back every credit return of one class until released; the other classes come
    back as usual."""

    def __init__(self, side, kind):
        self.ctrl = side.ctrl
        self.kind = kind
        self.kept = []
        self.active = True
        inner = self.ctrl.step

        def step(cycle):
            if self.active:
                ctrl = self.ctrl
                self.kept += [entry for entry in ctrl.returns if entry[1] == kind]
                ctrl.returns = deque(entry for entry in ctrl.returns if entry[1] != kind)
            inner(cycle)

        self.ctrl.step = step

    def release(self, cycle):
        self.active = False
        self.ctrl.returns = deque([(cycle, kind, amount) for _, kind, amount in self.kept] + list(self.ctrl.returns))
        self.kept = []


async def stall_never_returned(env, watch, stalled, kind, number):
    """One credit of the class on TX stalled, used by the first TLP, and never returned. The stall event drops
    what waits for it, so the flush finishes, side stalled is enumerated again and the bridge re-arms with no
    credit of the class. Reads and the other classes flow, and the class itself once its credit comes back."""
    env.log.info("round %d: %s credit of TX %s never returned through an egress stall", number, kind, stalled.name)
    what = f"round {number}: {kind} window of one on TX {stalled.name}, its credit held through an egress stall"
    live = stalled.peer
    base = number % ROUND_SLOTS * ROUND_PAGES * PAGE
    await stalled.host.bar0_write(REG_STALL_TIMEOUT, [STALL_US])
    await env.quiesce()
    hold = ClassHold(stalled, kind)
    mark = len(stalled.ctrl.tx_log)
    if kind == "ph":
        window_writes(env, live, 6, base)
        early = []
    else:
        early = window_reads(env, live, 6, base, size=256)
    await env.wait_for(lambda: live.ctrl.rx_idle() and len(stalled.ctrl.tx_log) > mark, ARRIVAL_LIMIT,
                       f"{what}: the first TLP of the class on TX {stalled.name}")
    await env.cycles(60)
    stalled_from = watch.last_header[stalled.name]
    earliest = stalled_from + STALL_US * CYCLES_PER_US
    latest = earliest + CYCLES_PER_US
    assert env.cycle < earliest - 50, f"{what}: stimulus: TX {stalled.name} took a header in cycle {stalled_from}"
    await env.cycles(earliest - env.cycle)
    assert watch.last_header[stalled.name] == stalled_from, f"{what}: stimulus: TX {stalled.name} took a header"
    env.stall_event(stalled, latest, follow=1)
    env.model.cont.pending = True
    await env.cycles(latest - env.cycle + 1)
    env.model.now = env.cycle
    env.model.cont.pending = False
    env.model.cont.unannounced_reset()
    await wait_answers(env, early, 2 * BOUND, f"{what}: host {live.name}'s reads waiting for the credit")
    kinds = [answer_kind(handle) for handle in early]
    sent = pieces_taken(stalled, mark)
    assert set(kinds) <= {"CA", "data"} and kinds.count("data") <= sent, \
        f"{what}: host {live.name}'s reads answered {kinds} with {sent} piece(s) sent"

    task = cocotb.start_soon(reenumerate(env, stalled))
    await env.wait_for(task.done, ENUMERATION_LIMIT, f"{what}: enumeration of side {stalled.name} again")
    await check_dropped(env, live, what)
    await clear_record(env)
    try:
        await env.rearm()
    except AssertionError as error:
        raise AssertionError(f"{what}: {error}, with {free_credits(stalled)} credits free on TX {stalled.name}") from None
    await env.cycles(200)
    if kind == "ph":
        handles = window_reads(env, live, 4, base + 8 * PAGE) + window_reads(env, stalled, 4, base + 12 * PAGE)
        await wait_answers(env, handles, ARRIVAL_LIMIT, f"{what}: reads after re-arm with no posted credit on TX "
                                                        f"{stalled.name}")
        assert {answer_kind(handle) for handle in handles} == {"data"}, f"{what}: reads after re-arm not answered with data"
    else:
        window_writes(env, live, 4, base + 8 * PAGE)
        window_writes(env, stalled, 4, base + 12 * PAGE)
    hold.release(env.cycle)
    handles = window_reads(env, live, 4, base + 16 * PAGE) + window_reads(env, stalled, 4, base + 20 * PAGE)
    window_writes(env, live, 4, base + 24 * PAGE)
    await wait_answers(env, handles, ARRIVAL_LIMIT, f"{what}: reads once the credit came back")
    assert {answer_kind(handle) for handle in handles} == {"data"}, f"{what}: reads not answered with data"
    await env.quiesce()
    env.check()
    watch.check(what)


@cocotb.test()
@with_context
async def test_stall_with_class_credit_never_returned(dut):
    """One posted header credit on TX B and one non-posted header credit on TX A, each used by the first TLP of
    its class and kept back by the far side. The egress stall of side B and then of side A must leave nothing
    that waits for the missing credit, so re-arm comes without it (Containment, Re-arm)."""
    credits = {name: dict(WIDE, infinite=False) for name in "AB"}
    credits["B"]["ph"] = 1
    credits["A"]["nph"] = 1
    env = await start(dut, "stall_never_returned_dunlin", watchdog=600_000, tx_pause=0.0, credits=credits)
    watch = CreditWatch(env)
    await stall_never_returned(env, watch, env.b, "ph", 1)
    await stall_never_returned(env, watch, env.a, "nph", 2)
