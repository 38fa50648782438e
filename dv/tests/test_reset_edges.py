from collections import deque

import cocotb
from cocotbext.pcie.core.tlp import CplStatus, TlpType
from cocotbext.pcie.core.utils import PcieId

from tb.controller import MAX_UNUSED_GRANTS
from tb.env import LAYOUTS
from tb.host import RequestAborted
from tb.model import (
    CFG_COMMAND, CFG_DEVICE_CONTROL, CFG_INTERRUPT, CONT_VALID, DEVCTL_INITIATE_FLR, EVENT_FLR, EVENT_HOT_RESET,
    EVENT_LINK_DOWN, REG_CONT_CAUSE, REG_CONT_STATUS, RxItem, STATUS_CONTAINED, STATUS_IN_RESET,
)
from tb.msg_model import REG_DB_MASK, REG_PEER_DB_SET, REG_SPAD
from tb.tlp_stream import TnbTlp, build_frame, frame_payload_beats, header_dwords
from test_cont import (
    BOUND, Traffic, answer_kind, bar0, place_offset, check_dropped, check_record, clear_errors, clear_record, program_segments,
    reenumerate, set_all_ones, start, wait_answers,
)
from test_msg import Vectors, msix_control
from test_reads import with_context
from test_reset import ResetWatch, frame_beats, reset_with_first_tlps

# The reference model acts on a reset input one edge after the edge that first samples it (interface
# specification, Containment, Events), so from the edge after that one the logic behind RX is in reset.
ACT_EDGES = 2
# An Initiate FLR starts its reset once its completion has started on TX, RX can take one more beat in the
# next cycle, and ready is low from the cycle after that for the 16 cycles of the reset (Reset).
INITIATED_QUIET = (2, 16)
GRANT_WAIT = 400  # cycles from the end of a reset to the first grant, far above any pipeline
MSIX_EVENT_VECTOR = 31
DOORBELL_VECTORS = (0, 1)


# PORT RULES
class Span:
    """One stretch of a side's reset inputs, from the first edge that samples one asserted."""

    def __init__(self, side, first, cut):
        self.side = side
        self.first = first
        self.released = None
        self.cut = cut
        self.held = False  # TX tready low at the act edge or the one before it
        self.starts = 0  # TX headers first presented after the act edge while an FLR is held
        self.first_ready = None  # first edge from the release with RX tready high
        self.first_grant = None

    def text(self):
        length = "still held" if self.released is None else f"{self.released - self.first} edges"
        return f"side {self.side} reset input from edge {self.first} ({length})"


class PortRules:
    """Samples both sides at every edge, through the controller's own sampling, and checks each handshake:

    - RX tready and the NP grant are low at every edge from the one after an event is acted on while a reset
      input is held, and inside the 16 cycles of an Initiate FLR reset;
    - TX tvalid is low from that edge on while a link down or hot reset is held;
    - while an FLR is held, at most one TLP not yet begun starts on that side's TX after the event, or two
      when tready was low at the act edge or the one before it.

    Hooks run after the controller's step, so they see the grant it has just counted."""

    def __init__(self, env):
        self.env = env
        self.failures = []
        self.history = {"A": deque(maxlen=ACT_EDGES + 1), "B": deque(maxlen=ACT_EDGES + 1)}
        self.spans = {"A": [], "B": []}
        self.windows = {"A": [], "B": []}
        self.initiated = {"A": [], "B": []}
        self.hooks = []
        self.tx_inside = {"A": False, "B": False}  # a TLP whose header TX took is still running
        self.tx_waiting = {"A": False, "B": False}  # the beat on the port at the last edge was not taken
        self.edges = 0
        for side in env.sides:
            self.wrap(side)
        original = env.scoreboard.on_initiate_flr

        def initiated(name, cycle):
            self.initiated[name].append(cycle)
            first, last = INITIATED_QUIET
            self.windows[name].append((cycle + first, cycle + last, f"Initiate FLR completion taken at edge {cycle}"))
            original(name, cycle)

        env.scoreboard.on_initiate_flr = initiated

    def wrap(self, side):
        original = side.ctrl.step

        def step(cycle):
            self.sample(side, cycle)
            original(cycle)
            for hook in list(self.hooks):
                hook(side, cycle)

        side.ctrl.step = step

    def fail(self, text):
        if len(self.failures) < 20:
            self.failures.append(text)
        self.env.log.error("%s", text)

    def open_span(self, name):
        spans = self.spans[name]
        return spans[-1] if spans and spans[-1].released is None else None

    def sample(self, side, cycle):
        self.edges += 1
        ctrl = side.ctrl
        name = side.name
        ports = {port: ctrl.ports[port].value.binstr for port in EVENT_PORTS_BY_NAME}
        cut = ports["link_up"] != "1" or ports["hot_reset"] == "1"
        asserted = cut or ports["flr"] == "1"
        ready = ctrl.rx_bus.tready.value.binstr == "1"
        grant = ctrl.np_grant.value.binstr == "1"
        valid = ctrl.tx_bus.tvalid.value.binstr == "1"
        taken = valid and ctrl.tx_bus.tready.value.binstr == "1"
        last = ctrl.tx_bus.tlast.value.binstr == "1"
        presented = valid and not self.tx_inside[name] and not self.tx_waiting[name]

        history = self.history[name]
        history.append((asserted, cut))
        span = self.open_span(name)
        if asserted and span is None:
            span = Span(name, cycle, cut)
            self.spans[name].append(span)
        elif not asserted and span is not None:
            span.released = cycle
        if span is None and self.spans[name]:
            previous = self.spans[name][-1]
            if previous.first_ready is None and ready:
                previous.first_ready = cycle
            if previous.first_grant is None and grant:
                previous.first_grant = cycle

        full = len(history) == history.maxlen
        quiet = full and all(entry[0] for entry in history)
        quiet_tx = full and all(entry[1] for entry in history)
        what = span.text() if span is not None else ""
        for first, last_edge, reason in self.windows[name]:
            if first <= cycle <= last_edge:
                quiet = True
                what = reason
        if quiet and ready:
            self.fail(f"edge {cycle}: RX {name} tready high inside a function reset, {what}")
        if quiet and grant:
            self.fail(f"edge {cycle}: side {name} NP grant pulse inside a function reset, {what}")
        if quiet_tx and valid:
            self.fail(f"edge {cycle}: TX {name} tvalid high while its link is down or in hot reset, {what}")

        if span is not None and not span.cut and span.first <= cycle <= span.first + ACT_EDGES - 1:
            span.held = span.held or not ctrl.tx_bus.tready.value.binstr == "1"
        if span is not None and not cut and presented and cycle >= span.first + ACT_EDGES:
            span.starts += 1
            allowed = 2 if span.held else 1
            if span.starts > allowed:
                self.fail(f"edge {cycle}: TX {name} presents TLP number {span.starts} begun after the FLR was acted "
                          f"on, where {allowed} may follow, {what}")

        if taken:
            self.tx_inside[name] = not last
        self.tx_waiting[name] = valid and not taken

    def report(self):
        for name in "AB":
            for span in self.spans[name]:
                ready = "never" if span.first_ready is None else f"+{span.first_ready - span.released}"
                grant = "never" if span.first_grant is None else f"+{span.first_grant - span.released}"
                self.env.log.info("%s: first RX tready %s, first grant %s edges from the release",
                                  span.text(), ready if span.released else "-", grant if span.released else "-")
            for cycle in self.initiated[name]:
                self.env.log.info("side %s Initiate FLR completion taken at edge %d", name, cycle)

    def check(self):
        self.report()
        assert self.edges > 0, "the port rules never sampled an edge"
        assert not self.failures, f"{len(self.failures)} handshake(s) against the reset rules: " + \
            "; ".join(self.failures[:8])


EVENT_PORTS_BY_NAME = ("link_up", "hot_reset", "flr")


# RAW RX OFFERS
class RawOffer:
    """One TLP driven on RX of a side by the test itself, with the controller's source stopped, each beat held
    until tready. From now (start()), or in the cycle after the first grant pulse sampled after a given edge
    (after_grant()). The model decides the TLP when release() is called, or when the grant is taken.

    A TLP that RX has partly taken is never cut on a link that stays up: after an FLR the controller still sends
    its remaining beats, which the bridge discards through tlast (Containment, Events). The source is stopped
    only once RX has taken that TLP's last beat, and the offer comes behind it."""

    def __init__(self, rules, side, tlp, what):
        self.rules = rules
        self.env = rules.env
        self.side = side
        self.what = what
        if tlp is not None:
            self.set_tlp(tlp)
        self.index = 0
        self.driving = False
        self.predicted = False
        self.grant_after = None
        self.start_edge = None
        self.presented = None  # first edge that samples the first beat
        self.taken = None  # edge that takes the header
        self.done = False
        self.stash = None
        self.stopped = False  # the controller's source is stopped
        self.at_once = False  # start(): drive as soon as the source is stopped

    def set_tlp(self, tlp):
        self.tlp = tlp
        words = header_dwords(tlp)
        payload = bytes(tlp.data) if tlp.has_data() else b""
        frame = build_frame(words, payload)
        self.item = RxItem(words + [0] * (4 - len(words)), payload, frame_payload_beats(frame), tlp)
        self.beats = frame_beats(frame)

    def take_over(self):
        """Stop the source now, or once the TLP that RX is inside has ended."""
        self.rules.hooks.append(self.hook)
        if not self.side.ctrl.rx_in_tlp:
            self.stop_source()

    def stop_source(self):
        """TLPs still in the source's queue go after this one, and one left on the port is withdrawn."""
        self.stopped = True
        ctrl = self.side.ctrl
        queued = ctrl.source.count()
        ctrl.source.assert_reset(True)
        keep = len(ctrl.rx_waiting) - queued
        for tlp in list(ctrl.rx_waiting)[:max(0, keep)]:
            ctrl.withdraw(tlp)
        keep = max(0, keep)
        kept_items = list(ctrl.rx_items)[keep:]
        self.stash = (list(ctrl.rx_waiting)[keep:], list(ctrl.rx_granted)[keep:], kept_items,
                      [item for item in ctrl.undecided if any(item is kept for kept in kept_items)])
        ctrl.rx_in_tlp = False
        ctrl.rx_waiting.clear()
        ctrl.rx_granted.clear()
        ctrl.rx_items.clear()
        ctrl.undecided.clear()

    def start(self):
        """Present the first beat from the next edge on, or from the edge after the TLP RX is inside has ended."""
        self.at_once = True
        self.take_over()
        if self.stopped:
            self.drive()

    def from_edge(self, edge):
        """Present the first beat from edge on, the model deciding the TLP as it is driven."""
        self.start_edge = edge
        self.take_over()

    def after_grant(self, edge):
        """Present the TLP in the cycle after the first grant pulse sampled after edge."""
        self.grant_after = edge
        self.take_over()

    def release(self):
        self.predict()

    def predict(self):
        if self.predicted:
            return
        self.predicted = True
        outcome = self.env.model.receive(self.side.name, self.item)
        outcome.rx_tlp = self.tlp
        outcome.source = self.side.name
        self.env.scoreboard.expect(self.side.name, outcome)

    def drive(self):
        bus = self.side.ctrl.rx_bus
        data, keep = self.beats[self.index]
        bus.tdata.value = data
        bus.tkeep.value = keep
        bus.tlast.value = int(self.index == len(self.beats) - 1)
        bus.tvalid.value = 1
        self.driving = True

    def hook(self, side, cycle):
        if side is not self.side or self.done:
            return
        ctrl = side.ctrl
        if not self.stopped:
            if ctrl.rx_in_tlp:
                return
            self.stop_source()
            if self.at_once:
                self.drive()
                return
        if not self.driving:
            if self.start_edge is not None and cycle + 1 >= self.start_edge:
                self.predict()
                self.drive()
            if self.grant_after is not None and cycle > self.grant_after and ctrl.grants > 0:
                # a grant the controller holds unused, or the pulse it has just counted, is spent on this TLP
                ctrl.grants -= 1
                self.predict()
                self.drive()
            return
        if self.presented is None:
            self.presented = cycle
        if ctrl.rx_bus.tready.value.binstr != "1":
            return
        if self.index == 0:
            self.taken = cycle
            self.tlp.rx_cycle = cycle
        self.index += 1
        if self.index < len(self.beats):
            self.drive()
            return
        self.tlp.rx_end = cycle
        bus = ctrl.rx_bus
        bus.tvalid.value = 0
        bus.tlast.value = 0
        self.done = True
        self.rules.hooks.remove(self.hook)
        waiting, granted, items, undecided = self.stash
        ctrl.rx_waiting = deque(waiting + list(ctrl.rx_waiting))
        ctrl.rx_granted = deque(granted + list(ctrl.rx_granted))
        ctrl.rx_items = deque(items + list(ctrl.rx_items))
        ctrl.undecided = deque(undecided + list(ctrl.undecided))
        ctrl.source.assert_reset(False)

    async def wait(self, limit):
        await self.env.wait_for(lambda: self.done, limit, f"{self.what}: TLP taken on RX {self.side.name}")


# TLPS OFFERED FIRST AFTER A RESET
def bar0_write_tlp(side):
    host = side.host
    address = host.bars[0] + REG_SPAD
    tlp = host.memory_tlp(True, address)
    tlp.set_addr_be_data(address, (0x5A5A_0000 | address & 0xFFFF).to_bytes(4, "little"))
    return tlp


def bar0_read_tlp(side):
    host = side.host
    address = host.bars[0] + REG_SPAD
    tlp = host.memory_tlp(False, address)
    tlp.tag = host.allocate_tag()
    tlp.address = address
    tlp.length = 1
    tlp.first_be, tlp.last_be = 0xF, 0
    return tlp


def message_tlp(side):
    tlp = TnbTlp()
    tlp.fmt_type = TlpType.MSG_BCAST
    tlp.requester_id = side.host.requester_id
    tlp.message_code = 0x19
    tlp.length = 0
    return tlp


def completion_tlp(side):
    tlp = TnbTlp()
    tlp.fmt_type = TlpType.CPL_DATA
    tlp.status = CplStatus.SC
    tlp.completer_id = PcieId(0x3C, 0x02, 0)
    tlp.requester_id = side.state.pcie_id
    tlp.tag = 0x15
    tlp.byte_count = 8
    tlp.lower_address = 0x10
    tlp.length = 2
    tlp.data = bytearray(range(8))
    return tlp


def config_read_tlp(side):
    return side.host.config_tlp(TlpType.CFG_READ_0, CFG_COMMAND)


def config_write_tlp(side):
    tlp = side.host.config_tlp(TlpType.CFG_WRITE_0, CFG_INTERRUPT, be=0x1)
    tlp.data = bytearray((0xA5).to_bytes(4, "little"))
    return tlp


POSTED_CLASSES = {"BAR0 write": bar0_write_tlp, "message": message_tlp, "completion": completion_tlp}
GRANTED_CLASSES = {"BAR0 read": bar0_read_tlp, "configuration read": config_read_tlp,
                   "configuration write": config_write_tlp}


# SETUP AND TRAFFIC
async def begin(dut, seed, watchdog, **settings):
    env = await start(dut, seed, watchdog=watchdog, **settings)
    rules = PortRules(env)
    for side in env.sides:
        side.mem.split = 64
        side.mem.shuffle = True
    await enable_msix(env)
    await env.quiesce()
    return env, rules


async def enable_msix(env):
    """MSI-X on both sides: the event vector and two doorbell vectors, doorbells 0 and 1 unmasked."""
    for side in env.sides:
        await enable_msix_side(side)


class LocalTraffic:
    """Configuration reads, BAR0 reads and doorbell rings of one host, until stopped or its side fails."""

    def __init__(self, env, side):
        self.env = env
        self.side = side
        self.stop = False
        self.peer = True
        self.sent = 0
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        rng = self.env.rng
        host = self.side.host
        while not self.stop and not self.env.failed[self.side.name]:
            kind = rng.randrange(4 if self.peer else 2)
            if kind == 0:
                request = host.cfg_read(CFG_COMMAND)
            elif kind == 1:
                request = host.bar0_read(REG_SPAD, 2)
            elif kind == 2:
                request = host.bar0_write(REG_SPAD + 4, [rng.getrandbits(32)])
            else:
                request = host.bar0_write(REG_PEER_DB_SET, [1 << rng.randrange(2)])
            cocotb.start_soon(quietly(request))
            self.sent += 1
            await self.env.cycles(rng.randint(6, 30))

    async def finish(self):
        self.stop = True
        await self.task


async def quietly(request):
    """A request of a host whose side fails is released with no completion."""
    try:
        await request
    except RequestAborted:
        pass


async def mixed_traffic(env, writes=40, reads=12):
    flows = {side.name: Traffic(env, side, writes, reads, gap=(2, 10)) for side in env.sides}
    local = {side.name: LocalTraffic(env, side) for side in env.sides}
    return flows, local


async def settle_peer_writes(env, local, what):
    """The reference model cannot place a peer write that reaches the head of its queue between an event's input
    and the cycle the event is acted on, so peer writes stop and drain before each event, while window, BAR0 and
    configuration traffic goes on."""
    for item in local.values():
        item.peer = False
    await env.cycles(32)
    await env.wait_for(env.model.msg.settled, 8_000, f"{what}: peer writes applied before the event")


async def hold_far_completions(env, side, what):
    """The reference model decides a far completion when RX takes its header and cannot see one that an FLR
    discards in the receive pipeline after that, whose piece then fails the Lower Address check with its next
    part. The far completer of the side therefore holds its completions around an FLR."""
    side.mem.pause()
    await env.cycles(8)
    await env.wait_for(lambda: not side.ctrl.rx_in_tlp and not any(
        tlp is not None and tlp.is_completion() for tlp in side.ctrl.rx_waiting), 4_000,
        f"{what}: far completions on RX {side.name} taken")
    await env.cycles(8)


def port_free(side):
    """RX is between TLPs and no finished one-beat frame waits on its port."""
    ctrl = side.ctrl
    waiting = ctrl.rx_bus.tvalid.value.binstr == "1" and ctrl.source.current_frame is None
    return not ctrl.rx_in_tlp and not waiting


async def stop_traffic(flows, local):
    for flow in flows.values():
        await flow.done()
    for item in local.values():
        await item.finish()


async def idle_grants(env, side, what):
    """Once idle with ALL_ONES clear the controller holds every grant (Flow control and the non-posted grant)."""
    await env.quiesce()
    await env.cycles(64)
    grants = side.ctrl.grants
    assert grants == MAX_UNUSED_GRANTS, f"{what}: side {side.name} controller holds {grants} unused grants once " \
                                        f"idle, expected {MAX_UNUSED_GRANTS}"


async def enable_msix_side(side):
    vectors = Vectors(side)
    for vector in DOORBELL_VECTORS + (MSIX_EVENT_VECTOR,):
        await vectors.program(vector)
    await side.host.bar0_write(REG_DB_MASK, [0xFFFF_FFFC])
    await msix_control(side)


async def rearm_after(env, failed, code, what):
    live = failed.peer
    await reenumerate(env, failed)
    await enable_msix_side(failed)
    await check_record(live, code, failed.name, what)
    await check_record(failed, code, failed.name, f"{what}, read by the failed side")
    await check_dropped(env, live, what)
    await clear_errors(failed)
    await clear_record(env)
    await env.rearm()
    status = (await bar0(live, REG_CONT_STATUS))[0]
    assert not status & STATUS_CONTAINED, f"{what}: CONT_STATUS {status:#x} after re-arm"


# ONE RESET IN MID-TRAFFIC
async def reset_round(env, rules, failed, code, first, hold, what, mid_tlp=False):
    """Traffic both ways, a reset input of failed asserted in mid-traffic and held for hold cycles, and the TLP
    first() given to RX in the first cycle the specification allows after the release: from the event on for a
    posted TLP, a completion or a message, and in the cycle after the first grant for a non-posted TLP. With
    mid_tlp the FLR comes inside a TLP on RX, which the controller presents again through the reset."""
    live = failed.peer
    flows, local = await mixed_traffic(env)
    await env.wait_for(lambda: all(flow.sent >= 10 for flow in flows.values()), 20_000, f"{what}: traffic")
    await settle_peer_writes(env, local, what)
    if code == EVENT_FLR:
        await hold_far_completions(env, failed, what)
    if mid_tlp:
        await env.wait_for(lambda: failed.ctrl.rx_in_tlp, 20_000, f"{what}: RX {failed.name} inside a TLP")
    elif first in POSTED_CLASSES:
        # the offer takes over the stream, so the event comes between TLPs
        await env.wait_for(lambda: port_free(failed), 20_000, f"{what}: RX {failed.name} between TLPs")
    event = env.cycle + 1
    env.fail({failed: code})
    offer = None
    if first is not None and first in POSTED_CLASSES:
        offer = RawOffer(rules, failed, POSTED_CLASSES[first](failed), what)
        offer.start()
    await env.cycles(hold)
    await flows[live.name].done()
    await local[live.name].finish()
    await stop_traffic(flows, local)
    handles = [handle for _, handle in flows[live.name].handles]
    before = [handle for handle in handles if getattr(handle.request, "rx_cycle", event) < event]
    await wait_answers(env, handles, 4 * BOUND, f"{what}: side {live.name} reads")
    late = [handle for handle in before if max(c.offered for c in handle.completions) > event + BOUND]
    assert not late, f"{what}: {len(late)} read(s) answered more than {BOUND} cycles after the event"
    kinds = {answer_kind(handle) for handle in handles}
    mode = "ones" if live.state.all_ones else "CA"
    assert kinds <= {"data", mode}, f"{what}: side {live.name} reads answered {kinds}"

    release = env.cycle + 1
    env.recover(failed)
    if offer is not None:
        offer.release()
    elif first is not None:
        offer = RawOffer(rules, failed, GRANTED_CLASSES[first](failed), what)
        offer.after_grant(release - 1)
    if offer is not None:
        await offer.wait(GRANT_WAIT + 200)
        env.log.info("%s: %s presented at edge %d, taken at %d, release first sampled at %d", what, first,
                     offer.presented, offer.taken, release)
        assert offer.taken >= release, f"{what}: the {first} offered through the reset was taken at edge " \
                                       f"{offer.taken}, before the release at {release}"
    failed.mem.resume()
    await idle_grants(env, failed, what)
    await rearm_after(env, failed, code, what)
    return offer


async def finish(env, rules, writes=30, reads=8):
    flows = [Traffic(env, side, writes, reads) for side in env.sides]
    for flow in flows:
        await flow.task
    handles = [handle for flow in flows for _, handle in flow.handles]
    await wait_answers(env, handles, 40_000, "reads after re-arm")
    kinds = {answer_kind(handle) for handle in handles}
    assert kinds <= {"data"}, f"reads after re-arm answered {kinds}"
    await env.quiesce(40_000)
    env.check()
    rules.check()


# TESTS
LINK_ROUNDS = (("A", "BAR0 write"), ("B", "BAR0 read"), ("A", "completion"), ("B", "message"),
               ("A", "configuration read"), ("B", "configuration write"))
HOT_ROUNDS = (("B", "completion"), ("A", "configuration write"), ("B", "BAR0 write"), ("A", "message"),
              ("B", "configuration read"), ("A", "BAR0 read"))
FLR_ROUNDS = (("A", "message"), ("B", "configuration read"), ("A", "BAR0 write"), ("B", "BAR0 read"),
              ("A", "configuration write"), ("B", "completion"))
NAMES = {EVENT_LINK_DOWN: "link down", EVENT_HOT_RESET: "hot reset", EVENT_FLR: "FLR"}


async def class_rounds(env, rules, code, rounds):
    for number, (name, first) in enumerate(rounds):
        failed = env.side(name)
        if number >= len(rounds) // 2:
            # the second half with the live side in all-ones mode, set again in every round because the round
            # before reset that side
            await set_all_ones(failed.peer, True)
        hold = env.rng.randint(40, 400)
        what = f"{NAMES[code]} of {name}, {first} first, held {hold} cycles"
        env.log.info("round: %s", what)
        await reset_round(env, rules, failed, code, first, hold, what)


@cocotb.test()
@with_context
async def test_link_down_mid_traffic_quiet_ports_and_first_tlp(dut):
    """Link down of each side in turn under window writes, split reads, configuration, BAR0 and doorbell traffic
    both ways. RX tready, the grant and TX tvalid of the failed side must stay low from the edge after the event
    is acted on while the link is down. After the release one TLP of each class is given to the failed RX in
    the first cycle the specification allows and judged by the model: a BAR0 write, a message and a completion
    offered through the reset, and a BAR0 read, a configuration read and a configuration write in the cycle
    after the first grant. Once idle the failed side's controller must hold 32 grants again."""
    env, rules = await begin(dut, "edge_link_lichen", watchdog=600_000)
    await class_rounds(env, rules, EVENT_LINK_DOWN, LINK_ROUNDS)
    await finish(env, rules)


@cocotb.test()
@with_context
async def test_hot_reset_mid_traffic_quiet_ports_and_first_tlp(dut):
    """The same rounds with a hot reset of each side."""
    env, rules = await begin(dut, "edge_hot_marten", watchdog=600_000)
    await class_rounds(env, rules, EVENT_HOT_RESET, HOT_ROUNDS)
    await finish(env, rules)


@cocotb.test()
@with_context
async def test_flr_mid_traffic_quiet_ports_and_first_tlp(dut):
    """The same rounds with an FLR of each side, raised between TLPs on the failed RX, where at most the TLPs
    that had started may leave the failed side's TX. Then an FLR of each side inside a TLP on its RX, whose
    remaining beats the controller keeps offering through the reset."""
    env, rules = await begin(dut, "edge_flr_heron", watchdog=700_000)
    await class_rounds(env, rules, EVENT_FLR, FLR_ROUNDS)
    for failed in env.sides:
        hold = env.rng.randint(40, 400)
        await reset_round(env, rules, failed, EVENT_FLR, None, hold, f"FLR of {failed.name} inside a TLP",
                          mid_tlp=True)
    await finish(env, rules)


# INITIATE FLR
async def initiated_round(env, rules, failed, first, what):
    """Host X stops its own traffic and writes Initiate FLR while host Y keeps sending. The TLP first() is
    presented on RX X from the second edge after the completion's header is taken, so from the first edge of
    the reset, for a posted class, or in the cycle after the first grant sampled after that reset."""
    live = failed.peer
    flows, local = await mixed_traffic(env)
    await env.wait_for(lambda: all(flow.sent >= 10 for flow in flows.values()), 20_000, f"{what}: traffic")
    await flows[failed.name].done()
    await local[failed.name].finish()
    await wait_answers(env, [handle for _, handle in flows[failed.name].handles], 4 * BOUND,
                       f"{what}: side {failed.name} reads")
    await env.wait_for(lambda: failed.ctrl.rx_idle() and not failed.ctrl.rx_bus.tvalid.value.binstr == "1",
                       4_000, f"{what}: RX {failed.name} idle")
    await settle_peer_writes(env, local, what)
    await hold_far_completions(env, failed, what)
    await env.wait_for(lambda: port_free(failed), 4_000, f"{what}: RX {failed.name} idle")
    mark = len(rules.initiated[failed.name])
    offer = RawOffer(rules, failed, None, what)
    control = failed.state.device_control | DEVCTL_INITIATE_FLR
    write = cocotb.start_soon(failed.host.cfg_write(CFG_DEVICE_CONTROL, control))

    def arm(side, cycle):
        if side is failed and len(rules.initiated[failed.name]) > mark:
            rules.hooks.remove(arm)
            started = rules.initiated[failed.name][mark]
            if first in POSTED_CLASSES:
                offer.set_tlp(POSTED_CLASSES[first](failed))
                offer.from_edge(started + INITIATED_QUIET[0])
            else:
                offer.set_tlp(GRANTED_CLASSES[first](failed))
                offer.after_grant(started + INITIATED_QUIET[1])

    rules.hooks.append(arm)
    completion = await write
    assert completion.status == CplStatus.SC, f"{what}: Initiate FLR write completed with {completion.status}"
    await offer.wait(GRANT_WAIT + 200)
    started = rules.initiated[failed.name][mark]
    env.log.info("%s: completion taken at edge %d, %s presented at %d and taken at %d (%+d)", what, started, first,
                 offer.presented, offer.taken, offer.taken - started)
    failed.mem.resume()
    await stop_traffic(flows, local)
    await wait_answers(env, [handle for _, handle in flows[live.name].handles], 4 * BOUND,
                       f"{what}: side {live.name} reads")
    await idle_grants(env, failed, what)
    await rearm_after(env, failed, 4, what)


@cocotb.test()
@with_context
async def test_initiate_flr_quiet_ports_and_first_tlp(dut):
    """Initiate FLR of each side in turn while the other host sends traffic. RX tready and the grant of the side
    stay low from the second edge after TX takes the header of the write's completion through the 16 cycles of
    the reset, and one TLP of each class is given to RX at the earliest edge the specification allows after it
    and judged by the model."""
    env, rules = await begin(dut, "edge_initiate_plover", watchdog=600_000)
    rounds = (("B", "BAR0 write"), ("A", "configuration read"), ("A", "message"), ("B", "BAR0 read"),
              ("B", "completion"), ("A", "configuration write"))
    for name, first in rounds:
        await initiated_round(env, rules, env.side(name), first, f"Initiate FLR of {name}, {first} first")
    await finish(env, rules)


# SHORT PULSES
async def pulse_round(env, rules, failed, code, length, what):
    """A reset input of failed asserted for length edges in mid-traffic. The event is recorded, the side's
    configuration space is reset, its grants are issued again, and the live side's reads are answered."""
    live = failed.peer
    flows, local = await mixed_traffic(env)
    await env.wait_for(lambda: all(flow.sent >= 10 for flow in flows.values()), 20_000, f"{what}: traffic")
    await settle_peer_writes(env, local, what)
    if code == EVENT_FLR:
        await hold_far_completions(env, failed, what)
    event = env.cycle + 1
    env.fail({failed: code})
    discard = failed.ctrl.tx_discard
    await env.cycles(length)
    beats = failed.ctrl.tx_beats
    env.recover(failed)
    if discard is None:
        # an FLR does not cut TX, so a TLP in the middle of its beats goes on
        failed.ctrl.tx_beats = beats
    else:
        # the TLP cut on TX may still show beats until the edge after the event is acted on
        failed.ctrl.tx_discard = discard

        def resume(side, cycle):
            if side is not failed:
                return
            failed.ctrl.tx_beats = []
            if cycle >= discard + 1 + ACT_EDGES:
                rules.hooks.remove(resume)
                failed.ctrl.resume_tx()

        rules.hooks.append(resume)
    await env.cycles(100)
    failed.mem.resume()
    await stop_traffic(flows, local)
    handles = [handle for _, handle in flows[live.name].handles]
    await wait_answers(env, handles, 4 * BOUND, f"{what}: side {live.name} reads")
    before = [handle for handle in handles if getattr(handle.request, "rx_cycle", event) < event]
    late = [handle for handle in before if max(c.offered for c in handle.completions) > event + BOUND]
    assert not late, f"{what}: {len(late)} read(s) answered more than {BOUND} cycles after the event"
    command = await failed.host.cfg_read(CFG_COMMAND)
    assert command is not None and command & 0xFFFF == 0, \
        f"{what}: Command reads {command} after the pulse, expected 0 after the function reset"
    await idle_grants(env, failed, what)
    await rearm_after(env, failed, code, what)


@cocotb.test()
@with_context
async def test_one_and_two_edge_pulses_of_each_input(dut):
    """The specification gives no minimum length for i_link_up, i_hot_reset or i_flr, so a pulse seen by one
    edge, and by two, the act latency, must each be an event with a full function reset."""
    env, rules = await begin(dut, "edge_pulse_wren", watchdog=600_000)
    rounds = ((env.a, EVENT_LINK_DOWN, 1), (env.b, EVENT_HOT_RESET, 1), (env.a, EVENT_FLR, 1),
              (env.b, EVENT_LINK_DOWN, 2), (env.a, EVENT_HOT_RESET, 2), (env.b, EVENT_FLR, 2),
              (env.b, EVENT_LINK_DOWN, 3), (env.a, EVENT_FLR, 3))
    for failed, code, length in rounds:
        what = f"{NAMES[code]} of {failed.name} for {length} edge(s)"
        env.log.info("round: %s", what)
        await pulse_round(env, rules, failed, code, length, what)
    await finish(env, rules)


# GLOBAL RESET
def halt_traffic(flows, local):
    """Stop sending at once, leaving what was sent in flight."""
    for flow in flows.values():
        flow.stop = True
    for item in local.values():
        item.stop = True


async def first_after_global(env, posted_side, posted, granted_side, granted, cycles):
    """Global reset of cycles edges in mid-traffic. In the cycle of the release posted is presented on one RX,
    and granted on the other in the cycle after its first grant."""
    flows, local = await mixed_traffic(env)
    await env.wait_for(lambda: all(flow.sent >= 12 for flow in flows.values()) and any(
        side.ctrl.rx_in_tlp for side in env.sides), 20_000, "traffic before the global reset")
    halt_traffic(flows, local)
    result = await reset_with_first_tlps(env, posted_side, posted(posted_side), granted_side,
                                         granted(granted_side), cycles=cycles)
    env.log.info("global reset of %d edge(s): %s waited %d cycles for tready, %s presented %d cycles after the "
                 "release", cycles, posted.__name__, result["write_wait"], granted.__name__, result["grant_cycle"])
    await stop_traffic(flows, local)
    for side in env.sides:
        await idle_grants(env, side, f"after a global reset of {cycles} edge(s)")
    await env.enumerate(ext_tag=(True, True))
    for side in env.sides:
        await program_segments(env, side)
        await enable_msix_side(side)
    for side in env.sides:
        status = (await bar0(side, REG_CONT_STATUS))[0]
        cause = (await bar0(side, REG_CONT_CAUSE))[0]
        assert not status & STATUS_CONTAINED and not cause & CONT_VALID, \
            f"side {side.name} after the global reset: CONT_STATUS {status:#x}, CONT_CAUSE {cause:#x}, expected armed " \
            f"with no record"
    for side in env.sides:
        await clear_errors(side)


@cocotb.test()
@with_context
async def test_global_reset_short_pulses_mid_traffic(dut):
    """i_rst_n low for one edge, for one edge again and for two, each in mid-traffic. The ports stay low at
    every edge that samples the reset, a TLP of another class is presented in the cycle of each release and a
    non-posted one in the cycle after the first grant, each judged by the model, both controllers hold 32 grants
    once idle, and the bridge leaves each reset armed with no record."""
    watch = ResetWatch(dut)
    env, rules = await begin(dut, "edge_global_puffin", watchdog=600_000)
    await first_after_global(env, env.a, completion_tlp, env.b, bar0_read_tlp, 1)
    await first_after_global(env, env.b, message_tlp, env.a, config_write_tlp, 1)
    await first_after_global(env, env.a, bar0_write_tlp, env.b, config_read_tlp, 2)
    await finish(env, rules)
    watch.check(4, 8 + 1 + 1 + 2)


async def global_reset_while_held(env, rules, failed, code, what):
    """An event of failed in mid-traffic, then a global reset with the event's input still asserted, released
    later. No event rises after the global reset, so the bridge stays armed, and the side stays in function
    reset until its input is released."""
    live = failed.peer
    flows, local = await mixed_traffic(env)
    await env.wait_for(lambda: all(flow.sent >= 10 for flow in flows.values()), 20_000, f"{what}: traffic")
    await settle_peer_writes(env, local, what)
    env.fail({failed: code})
    await env.cycles(env.rng.randint(30, 120))
    halt_traffic(flows, local)
    await env.reset(cycles=env.rng.randint(1, 6), held={failed: code})
    await stop_traffic(flows, local)

    # the live side comes up alone
    await env.enumerate_side(live, LAYOUTS[live.name], 256, 512, True, True, True)
    await program_segments(env, live)
    status = (await bar0(live, REG_CONT_STATUS))[0]
    cause = (await bar0(live, REG_CONT_CAUSE))[0]
    env.log.info("%s: after the global reset CONT_STATUS %#x CONT_CAUSE %#x", what, status, cause)
    assert not status & STATUS_CONTAINED and not cause & CONT_VALID and status & STATUS_IN_RESET[failed.name], \
        f"{what}: CONT_STATUS {status:#x} and CONT_CAUSE {cause:#x} after the global reset, expected armed with no " \
        f"record and side {failed.name} in reset"
    # toward a side in reset the far Bus Master Enable is clear, so window requests are refused
    flow = Traffic(env, live, 8, 4)
    await flow.task
    await wait_answers(env, [handle for _, handle in flow.handles], 4 * BOUND, f"{what}: side {live.name} reads")
    await env.quiesce()
    await env.cycles(env.rng.randint(100, 400))

    offer = RawOffer(rules, failed, bar0_write_tlp(failed), what)
    offer.start()
    await env.cycles(20)
    release = env.cycle + 1
    env.recover(failed)
    offer.release()
    await offer.wait(GRANT_WAIT)
    assert offer.taken >= release, f"{what}: the write offered in reset was taken at {offer.taken}, before {release}"
    await idle_grants(env, failed, what)
    await env.enumerate_side(failed, LAYOUTS[failed.name], 256, 512, True, True, True)
    await program_segments(env, failed)
    await enable_msix_side(failed)
    await enable_msix_side(live)
    for side in env.sides:
        await clear_errors(side)


@cocotb.test()
@with_context
async def test_global_reset_while_side_in_reset(dut):
    """An FLR of B held through a global reset in mid-traffic and released long after it, then a hot reset of A
    held the same way. Every edge after the release sees the side's function reset, so its RX tready and grant
    stay low until its input is released, the bridge stays armed, and traffic crosses once both sides are
    enumerated."""
    env, rules = await begin(dut, "edge_global_held_ibis", watchdog=600_000)
    await global_reset_while_held(env, rules, env.b, EVENT_FLR, "FLR of B through a global reset")
    await global_reset_while_held(env, rules, env.a, EVENT_HOT_RESET, "hot reset of A through a global reset")
    await finish(env, rules)


# A RESET HELD ACROSS RE-ENUMERATION
@cocotb.test()
@with_context
async def test_link_down_held_while_other_host_reenumerates(dut):
    """Link B goes down in mid-traffic with a BAR0 write offered on RX B, and stays down while side A goes
    through a hot reset, is enumerated again and sends window, BAR0 and configuration traffic while contained.
    RX B never takes a beat and issues no grant in all that time. B then comes up, the write is judged by the
    model, the record keeps the first event, and the bridge re-arms."""
    env, rules = await begin(dut, "edge_held_osprey", watchdog=600_000)
    flows, local = await mixed_traffic(env)
    await env.wait_for(lambda: all(flow.sent >= 10 for flow in flows.values()), 20_000, "traffic")
    await settle_peer_writes(env, local, "link B held down")
    env.fail({env.b: EVENT_LINK_DOWN})
    offer = RawOffer(rules, env.b, bar0_write_tlp(env.b), "link B held down")
    offer.start()
    await env.cycles(100)
    await stop_traffic(flows, local)
    await wait_answers(env, [handle for _, handle in flows["A"].handles], 4 * BOUND, "side A reads")

    env.fail({env.a: EVENT_HOT_RESET})
    await env.cycles(env.rng.randint(50, 150))
    env.recover(env.a)
    await reenumerate(env, env.a)
    await enable_msix_side(env.a)
    flow = Traffic(env, env.a, 20, 8)
    chatter = LocalTraffic(env, env.a)
    await flow.task
    await chatter.finish()
    await wait_answers(env, [handle for _, handle in flow.handles], 4 * BOUND, "side A reads while B is down")
    kinds = {answer_kind(handle) for _, handle in flow.handles}
    assert kinds <= {"CA"}, f"side A reads while contained answered {kinds}"
    await env.quiesce()
    status = (await bar0(env.a, REG_CONT_STATUS))[0]
    assert status & STATUS_CONTAINED and status & STATUS_IN_RESET["B"], \
        f"CONT_STATUS {status:#x} with B still down, expected contained with B in reset"
    await check_record(env.a, EVENT_LINK_DOWN, "B", "link B held down")
    held_for = env.cycle - rules.spans["B"][-1].first
    env.log.info("link B held down for %d cycles", held_for)

    release = env.cycle + 1
    env.recover(env.b)
    offer.release()
    await offer.wait(GRANT_WAIT)
    assert offer.taken >= release, f"the write offered on RX B was taken at {offer.taken}, before {release}"
    await idle_grants(env, env.b, "link B held down")
    await rearm_after(env, env.b, EVENT_LINK_DOWN, "link B held down")
    await finish(env, rules)


# A CONFIGURATION REQUEST RIGHT AFTER AN FLR
async def quiet_reset_round(env, rules, failed, code, first, delay, pieces, what):
    """With no other traffic, a reset input of failed held for 100 cycles, then the TLP first() presented in the
    cycle after the first grant sampled delay edges or more after the release. With pieces, four reads of the
    other host have pieces outstanding at the far completer of failed, held there until RX has taken the TLP.
    Its completion must come."""
    live = failed.peer
    await env.quiesce()
    handles = []
    if pieces:
        failed.mem.pause()
        mark = len(failed.mem.requests)
        handles = [live.host.window_read(0, place_offset((0, 2), 0x4_0000 + 0x200 * number), 512)
                   for number in range(4)]
        await env.wait_for(lambda: len(failed.mem.requests) - mark >= 4, 4_000, f"{what}: pieces sent")
    env.fail({failed: code})
    await env.cycles(100)
    await wait_answers(env, handles, 2 * BOUND, f"{what}: side {live.name} reads")
    release = env.cycle + 1
    env.recover(failed)
    tlp = GRANTED_CLASSES[first](failed)
    done = []
    env.scoreboard.wait_completion(failed.name, tlp.requester_id, tlp.tag, done.append)
    offer = RawOffer(rules, failed, tlp, what)
    offer.after_grant(release - 1 + delay)
    await offer.wait(GRANT_WAIT + delay)
    failed.mem.resume()
    await env.wait_for(lambda: done, 2_000, f"{what}: completion of the {first} taken at edge {offer.taken}, "
                                            f"{offer.taken - release} edges after the release")
    assert done[0] is not None, f"{what}: the {first} was given up"
    await idle_grants(env, failed, what)
    await rearm_after(env, failed, code, what)


async def restart_after_failed_round(env, rules):
    """A global reset and a fresh enumeration after a failed round, so that the next round starts from a clean
    bridge and a clean scoreboard."""
    for hook in list(rules.hooks):
        rules.hooks.remove(hook)
    for side in env.sides:
        side.mem.resume()
        side.ctrl.rx_bus.tvalid.value = 0
        side.ctrl.source.assert_reset(False)
    await env.reset(cycles=4)
    await env.enumerate(ext_tag=(True, True))
    for side in env.sides:
        await program_segments(env, side)
        await enable_msix_side(side)
        await clear_errors(side)
    await env.quiesce()


async def first_grant_sweep(dut, seed, code):
    env, rules = await begin(dut, seed, watchdog=400_000)
    problems = []
    rounds = [(first, failed, delay, pieces) for first in ("configuration write", "configuration read", "BAR0 read")
              for failed in env.sides for delay, pieces in ((0, False), (0, True), (40, True))]
    for first, failed, delay, pieces in rounds:
        what = f"{NAMES[code]} of {failed.name}, {first} at the first grant from +{delay}" + \
            (" with far pieces held" if pieces else "")
        env.log.info("round: %s", what)
        try:
            await quiet_reset_round(env, rules, failed, code, first, delay, pieces, what)
        except AssertionError as error:
            problems.append(str(error).split("; scoreboard")[0])
            env.log.error("%s", problems[-1])
            try:
                await restart_after_failed_round(env, rules)
            except AssertionError as restart_error:
                problems.append(f"the rounds after '{what}' were not run, the restart failed: "
                                f"{str(restart_error).split('; scoreboard')[0]}")
                break
    assert not problems, f"{len(problems)} problem(s) in the rounds: " + " | ".join(problems)
    await finish(env, rules)


@cocotb.test()
@with_context
async def test_request_at_first_grant_after_flr(dut):
    """With the bridge otherwise idle, a configuration write, a configuration read and a BAR0 read of each host
    are presented in the cycle after the first grant that follows an FLR of its side, without and with pieces of
    the other host's reads outstanding at the far completer, and 40 cycles later. Each must be completed."""
    await first_grant_sweep(dut, "edge_first_grant_tern", EVENT_FLR)


@cocotb.test()
@with_context
async def test_request_at_first_grant_after_hot_reset(dut):
    """The same after a hot reset of each side."""
    await first_grant_sweep(dut, "edge_first_grant_skua", EVENT_HOT_RESET)
