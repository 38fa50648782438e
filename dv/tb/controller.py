import logging
from collections import deque

from cocotb.triggers import RisingEdge
from cocotb_bus.bus import Bus
from cocotbext.axi import AxiStreamBus, AxiStreamSink, AxiStreamSource

from .model import COMPLETION_TYPES, MEMORY_WRITES, MESSAGE_TYPES, SUPPORTED_TYPES
from .scoreboard import EVENT_LATENCY
from .tlp_stream import beats_to_tlp

CREDIT_CLASSES = ("ph", "pd", "nph", "npd", "cplh", "cpld")
CREDIT_WIDTH = {"ph": 12, "pd": 16, "nph": 12, "npd": 16, "cplh": 12, "cpld": 16}
DEFAULT_CREDITS = {"ph": 32, "pd": 512, "nph": 32, "npd": 64, "cplh": 64, "cpld": 1024}
MAX_UNUSED_GRANTS = 32
GRANT_SETTLE = 2  # grant pulses this many edges after a reset input changes may come from before it


class StreamBus(AxiStreamBus):
    """Stream bus whose ready travels against the i_/o_ prefix of its data."""

    def __init__(self, entity, names):
        Bus.__init__(self, entity, None, names)


class TxSink(AxiStreamSink):
    """Sink that only drives tready, because the environment samples each TX beat once."""

    async def _run(self):
        clock_edge = RisingEdge(self.clock)
        ready = None
        while True:
            await clock_edge
            want = 0 if self.pause else 1
            if want != ready:
                self.bus.tready.value = want
                ready = want


def random_pause(rng, probability):
    while True:
        yield rng.random() < probability


def needs_grant(frame):
    """A frame carries a non-posted TLP, which the controller sends only on a grant."""
    dword = int.from_bytes(bytes(frame.tdata[:4]), "little")
    kind = (dword >> 29 & 0x7, dword >> 24 & 0x1F)
    return kind in SUPPORTED_TYPES and kind not in MEMORY_WRITES | MESSAGE_TYPES | COMPLETION_TYPES


def tlp_credits(tlp):
    """(header class, data class, data credits) that a TX TLP consumes."""
    kind = (tlp.fmt, tlp.type)
    data = (len(tlp.data) + 15) // 16
    if kind in MEMORY_WRITES or kind in MESSAGE_TYPES:
        return "ph", "pd", data
    if kind in COMPLETION_TYPES:
        return "cplh", "cpld", data
    return "nph", "npd", data


class Controller:
    """PCIe controller model of one side: RX and TX streams, NP grants and far credits."""

    def __init__(self, env, name):
        self.env = env
        self.name = name
        self.log = logging.getLogger(f"cocotb.tb.ctrl{name}")
        dut = env.dut
        prefix = name.lower()
        self.clock = dut.i_clk

        rx_bus = StreamBus(dut, {
            "tdata": f"i_{prefix}_rx_tdata", "tkeep": f"i_{prefix}_rx_tkeep", "tlast": f"i_{prefix}_rx_tlast",
            "tvalid": f"i_{prefix}_rx_tvalid", "tready": f"o_{prefix}_rx_tready"})
        tx_bus = StreamBus(dut, {
            "tdata": f"o_{prefix}_tx_tdata", "tkeep": f"o_{prefix}_tx_tkeep", "tlast": f"o_{prefix}_tx_tlast",
            "tvalid": f"o_{prefix}_tx_tvalid", "tready": f"i_{prefix}_tx_tready"})
        self.rx_bus = rx_bus
        self.tx_bus = tx_bus
        self.source = AxiStreamSource(rx_bus, dut.i_clk, dut.i_rst_n, reset_active_level=False)
        self.sink = TxSink(tx_bus, dut.i_clk, dut.i_rst_n, reset_active_level=False)
        self.source.log.setLevel(logging.WARNING)
        self.sink.log.setLevel(logging.WARNING)

        self.np_grant = getattr(dut, f"o_{prefix}_np_grant")
        self.limit_signals = {kind: getattr(dut, f"i_{prefix}_fc_{kind}_limit") for kind in CREDIT_CLASSES}
        self.infinite_signals = {kind: getattr(dut, f"i_{prefix}_fc_{kind}_infinite") for kind in CREDIT_CLASSES}
        self.ports = {port: getattr(dut, f"i_{prefix}_{port}") for port in ("link_up", "hot_reset", "flr")}
        self.restore_ports()

        self.initial = dict(DEFAULT_CREDITS)
        self.infinite = {kind: kind in ("cplh", "cpld") for kind in CREDIT_CLASSES}
        self.held = False
        self.return_delay = (2, 12)
        self.rx_log = []
        self.tx_log = []
        self.reset_state()
        for kind in CREDIT_CLASSES:
            self.limit_signals[kind].setimmediatevalue(self.limit[kind])
            self.infinite_signals[kind].setimmediatevalue(int(self.infinite[kind]))

    # STATE
    def reset_state(self):
        self.grants = 0
        self.pending_np = deque()
        self.rx_waiting = deque()  # TLPs queued on the source whose first beat has not gone yet
        self.rx_granted = deque()  # for each of them, whether it was sent on a grant
        self.rx_items = deque()  # for each of them, its RxItem when the model has not decided it yet
        self.undecided = deque()  # RxItems in RX order from the first completion not yet taken
        self.reset_begins = None  # (first, last) cycle a function reset of this side may begin in
        self.rx_sampled = None  # last cycle whose RX edge has been sampled
        self.take_back_due = False
        self.rx_in_tlp = False
        self.rx_current = None
        self.rx_beats = 0  # beats taken of the TLP in flight on RX
        self.grant_mute = 0  # grant pulses up to this cycle are forgotten
        self.tx_discard = None  # cycle from which TX beats are discarded while the link is down
        self.tx_beats = []
        self.tx_limits = None
        self.tx_start = 0
        self.tx_offered = None  # first cycle the current TX header was valid
        self.consumed = {kind: 0 for kind in CREDIT_CLASSES}
        self.limit = dict(self.initial)
        self.returns = deque()  # (due cycle, class, amount)
        self.held_returns = []
        self.source.clear()

    def drive_credits(self):
        for kind in CREDIT_CLASSES:
            self.limit_signals[kind].value = self.limit[kind] % (1 << CREDIT_WIDTH[kind])
            self.infinite_signals[kind].value = int(self.infinite[kind])

    # CREDIT CONTROL
    def set_credits(self, infinite=None, **limits):
        """Credits available beyond what has been consumed; infinite is a bool or a list of classes."""
        for kind, value in limits.items():
            if kind not in CREDIT_CLASSES:
                raise ValueError(f"unknown credit class {kind}")
            self.initial[kind] = value
            self.limit[kind] = (self.consumed[kind] + value) % (1 << CREDIT_WIDTH[kind])
        if infinite is not None:
            chosen = set(CREDIT_CLASSES) if infinite is True else set() if infinite is False else set(infinite)
            for kind in CREDIT_CLASSES:
                self.infinite[kind] = kind in chosen
        self.drive_credits()

    def hold_credits(self):
        self.held = True

    def release_credits(self):
        self.held = False
        for kind, amount in self.held_returns:
            self.limit[kind] = (self.limit[kind] + amount) % (1 << CREDIT_WIDTH[kind])
        self.held_returns = []
        self.drive_credits()

    def tx_pause(self, probability):
        if probability:
            self.sink.set_pause_generator(random_pause(self.env.rng, probability))
        else:
            self.sink.clear_pause_generator()
            self.sink.pause = False

    def rx_gaps(self, probability):
        if probability:
            self.source.set_pause_generator(random_pause(self.env.rng, probability))
        else:
            self.source.clear_pause_generator()
            self.source.pause = False

    async def hold_tx_after(self, count, what):
        """Hold TX tready low once count beats of the TLP on the port have been taken."""
        bus = self.tx_bus
        edge = RisingEdge(self.clock)
        taken = 0
        for _ in range(4_000):
            await edge
            if bus.tvalid.value.binstr == "1" and bus.tready.value.binstr == "1":
                taken += 1
                assert bus.tlast.value.binstr != "1", f"{what} ended before TX {self.name} was held"
                if taken == count:
                    self.sink.pause = True
                    bus.tready.value = 0
                    return
        raise AssertionError(f"TX {self.name} took {taken} beats of {what} in 4,000 cycles")

    async def hold_tx_after_tlp(self, what, limit=4_000):
        """Hold TX tready low once the last beat of the TLP on the port has been taken, so the next header waits
        on the port."""
        bus = self.tx_bus
        edge = RisingEdge(self.clock)
        for _ in range(limit):
            await edge
            if bus.tvalid.value.binstr == "1" and bus.tready.value.binstr == "1" and bus.tlast.value.binstr == "1":
                self.sink.pause = True
                bus.tready.value = 0
                return
        raise AssertionError(f"{what}: no TLP ended on TX {self.name} within {limit:,} cycles")

    # LINK AND FUNCTION RESETS
    def restore_ports(self):
        for port, signal in self.ports.items():
            signal.setimmediatevalue(1 if port == "link_up" else 0)
        self.tx_discard = None

    def drive(self, port, value):
        self.ports[port].value = value

    def forget_grants(self):
        """A function reset of this side begins: unused grants are gone, and pulses just after it are old.
        Non-posted TLPs queued on grants from before the reset are never sent, and one on the port that RX has
        not taken is taken back, because the bridge may have forgotten its grant by the next edge."""
        self.grants = 0
        self.grant_mute = self.env.cycle + GRANT_SETTLE

        source = self.source
        queued = []
        while not source.queue.empty():
            queued.append(source.queue.get_nowait())
        source.queue_occupancy_bytes = 0
        source.queue_occupancy_frames = 0
        start = max(0, len(self.rx_waiting) - len(queued))
        waiting = list(self.rx_waiting)[start:]
        items = list(self.rx_items)[start:]
        self.rx_waiting = deque(list(self.rx_waiting)[:start])
        self.rx_granted = deque(list(self.rx_granted)[:start])
        self.rx_items = deque(list(self.rx_items)[:start])
        for index, frame in enumerate(queued):
            tlp = waiting[index] if index < len(waiting) else None
            if needs_grant(frame):
                self.withdraw(tlp)
                frame.handle_tx_complete()
            else:
                self.queue_rx(frame, tlp, items[index] if index < len(items) else None)
        self.prune_undecided()
        # The port can be judged only once this edge's RX handshake has been sampled, or a header taken at it
        # would be cut from its payload.
        if self.rx_sampled == self.env.cycle:
            self.take_back()
        else:
            self.take_back_due = True

    def take_back(self):
        """A TLP on the port that needs a grant and has not been taken is withdrawn."""
        if self.rx_in_tlp or not self.rx_granted or not self.rx_granted[0]:
            return
        self.source.assert_reset(True)
        self.source.assert_reset(False)
        self.rx_granted.popleft()
        self.rx_items.popleft()
        self.prune_undecided()
        self.withdraw(self.rx_waiting.popleft())

    def withdraw(self, tlp):
        """A non-posted TLP that will never be sent: the host is told that no completion comes."""
        if tlp is None:
            return
        tlp.withdrawn = True
        scoreboard = self.env.scoreboard
        key = (int(tlp.requester_id), tlp.tag)
        scoreboard.completions[self.name].pop(key, None)
        scoreboard.optional_completions[self.name].pop(key, None)
        waiter = scoreboard.waiters[self.name].pop(key, None)
        if waiter is not None:
            waiter(None)

    def abandon(self, keep_in_flight):
        """Drop what waits on RX; the TLP in flight is cut unless keep_in_flight, and far completions stay on an FLR."""
        source = self.source
        queued = []
        while not source.queue.empty():
            queued.append(source.queue.get_nowait())
        source.queue_occupancy_bytes = 0
        source.queue_occupancy_frames = 0
        waiting = list(self.rx_waiting)
        current = source.current_frame
        unstarted = current is not None and not self.rx_in_tlp
        if unstarted or (self.rx_in_tlp and not keep_in_flight):
            source.assert_reset(True)
            source.assert_reset(False)
            if unstarted:
                queued.insert(0, current)
            self.rx_in_tlp = False
            self.rx_current = None
        # a one-beat TLP already on the port stays there, unless forget_grants took it back
        head = max(0, len(waiting) - len(queued))
        items = list(self.rx_items)
        self.rx_waiting = deque(waiting[:head])
        self.rx_granted = deque(list(self.rx_granted)[:head])
        self.rx_items = deque(items[:head])
        self.pending_np.clear()
        tail = len(waiting) - len(queued)
        for frame, tlp, item in zip(queued, waiting[tail:], items[tail:]):
            if keep_in_flight and tlp is not None and tlp.is_completion():
                self.queue_rx(frame, tlp, item)
            else:
                frame.handle_tx_complete()
        self.prune_undecided()

    def cut_tx(self):
        """The link went down: the TLP in flight on TX is discarded and so is anything taken until it is up."""
        if self.tx_beats:
            self.discard_tx_header(self.tx_beats[0][0])
        self.tx_beats = []
        self.tx_offered = None
        self.tx_discard = self.env.cycle

    def resume_tx(self):
        self.tx_discard = None
        self.tx_beats = []

    def discard_tx_header(self, data):
        """TX took the header of a TLP whose rest was cut, so it counts as received and its credits go back as
        for any other. The limits stay cumulative across the link down or hot reset."""
        dwords = [(data >> (32 * n)) & 0xFFFFFFFF for n in range(4)]
        self.env.scoreboard.tx_cut(self.name, dwords)
        fmt, kind = dwords[0] >> 29, dwords[0] >> 24 & 0x1F
        length = dwords[0] & 0x3FF or 1024
        data_credits = (4 * length + 15) // 16 if fmt & 0x2 else 0
        if (fmt, kind) in MEMORY_WRITES or (fmt, kind) in MESSAGE_TYPES:
            classes = ("ph", "pd")
        elif (fmt, kind) in COMPLETION_TYPES:
            classes = ("cplh", "cpld")
        else:
            classes = ("nph", "npd")
        for kind_name, needed in zip(classes, (1, data_credits)):
            if not needed:
                continue
            # counted while infinite too, as in finish_tx
            width = CREDIT_WIDTH[kind_name]
            self.consumed[kind_name] = (self.consumed[kind_name] + needed) % (1 << width)
            if not self.infinite[kind_name]:
                self.returns.append((self.env.cycle + self.return_delay[1], kind_name, needed))

    # RX
    def queue_rx(self, frame, tlp, item=None):
        self.rx_waiting.append(tlp)
        self.rx_granted.append(needs_grant(frame))
        self.rx_items.append(item)
        self.source.send_nowait(frame)

    # DECISIONS AT RX
    def defer(self, item):
        """A far completion is decided when RX takes its header, and TLPs queued behind it wait for that."""
        if self.undecided or item.fmt_type in COMPLETION_TYPES:
            self.undecided.append(item)
            return True
        return False

    def prune_undecided(self):
        queued = {id(item) for item in self.rx_items if item is not None}
        self.undecided = deque(item for item in self.undecided if id(item) in queued)

    def decide_taken(self, item, cycle):
        """RX took the header of item: it is decided now, and so are the requests behind it up to the next
        completion, which were held back only to keep the model in RX order."""
        if not self.undecided or self.undecided[0] is not item:
            return
        self.undecided.popleft()
        model = self.env.model
        window = self.reset_begins
        if window is not None and window[0] <= cycle <= window[1] and item.fmt_type in COMPLETION_TYPES:
            # Taken as the function reset begins, so it is still in the receive pipeline and is discarded.
            model.lost_completion(model.sides[self.name], item)
        else:
            self.expect(model.receive(self.name, item), item)
        while self.undecided and self.undecided[0].fmt_type not in COMPLETION_TYPES:
            later = self.undecided.popleft()
            self.expect(model.receive(self.name, later), later)

    def expect(self, outcome, item):
        outcome.rx_tlp = item.tlp
        outcome.source = self.name
        self.env.scoreboard.expect(self.name, outcome)

    def rx_idle(self):
        return not self.pending_np and not self.rx_waiting and self.source.empty() and not self.source.active

    # PER-CYCLE WORK
    def step(self, cycle):
        """Sample both streams and the grant at one rising edge and update credits."""
        if self.np_grant.value.binstr == "1" and cycle > self.grant_mute:
            # Unused grants are kept across a function reset begun by an egress stall, which the controller
            # cannot see.
            self.grants += 1
            if self.grants > MAX_UNUSED_GRANTS:
                text = f"side {self.name} cycle {cycle}: {self.grants} unused NP grants, more than {MAX_UNUSED_GRANTS}"
                self.env.scoreboard.error(text)
                raise AssertionError(text)

        rx_valid = self.rx_bus.tvalid.value.binstr == "1"
        if rx_valid and self.rx_bus.tready.value.binstr == "1":
            if not self.rx_in_tlp:
                tlp = self.rx_waiting.popleft() if self.rx_waiting else None
                if self.rx_granted:
                    self.rx_granted.popleft()
                item = self.rx_items.popleft() if self.rx_items else None
                self.rx_log.append((cycle, tlp))
                self.rx_current = tlp
                self.rx_beats = 0
                if tlp is not None:
                    tlp.rx_cycle = cycle
                if item is not None:
                    self.decide_taken(item, cycle)
            self.rx_beats += 1
            self.rx_in_tlp = self.rx_bus.tlast.value.binstr != "1"
            if not self.rx_in_tlp and self.rx_current is not None:
                self.rx_current.rx_end = cycle
        self.rx_sampled = cycle
        if self.take_back_due:
            self.take_back_due = False
            self.take_back()

        for item, outcome in self.env.model.settle_held(self.name, cycle):
            outcome.rx_tlp = item.tlp
            outcome.source = self.name
            self.env.scoreboard.expect(self.name, outcome)

        self.sample_tx(cycle)

        while self.grants and self.pending_np:
            self.grants -= 1
            self.env.dispatch(self, *self.pending_np.popleft())

        changed = False
        while self.returns and self.returns[0][0] <= cycle:
            _, kind, amount = self.returns.popleft()
            if self.held:
                self.held_returns.append((kind, amount))
            else:
                self.limit[kind] = (self.limit[kind] + amount) % (1 << CREDIT_WIDTH[kind])
                changed = True
        if changed:
            self.drive_credits()

    def sample_tx(self, cycle):
        valid = self.tx_bus.tvalid.value
        ready = self.tx_bus.tready.value.binstr == "1"
        self.env.scoreboard.note_port(self.name, cycle, not ready)
        if not valid.is_resolvable:
            self.env.scoreboard.error(f"TX {self.name} cycle {cycle}: tvalid is {valid.binstr} after reset")
            return
        if not int(valid):
            if self.tx_beats and ready:
                self.env.scoreboard.error(f"TX {self.name} cycle {cycle}: tvalid dropped inside a TLP while tready was high")
            return
        if self.tx_offered is None:
            self.tx_offered = cycle
        if not ready:
            return
        if self.tx_discard is not None:
            self.discard_beat(cycle)
            return
        data = self.tx_bus.tdata.value
        keep = self.tx_bus.tkeep.value
        if not (data.is_resolvable and keep.is_resolvable):
            self.env.scoreboard.error(f"TX {self.name} cycle {cycle}: X or Z in a valid beat")
            data_value, keep_value = 0, 0
        else:
            data_value, keep_value = data.integer, keep.integer
        if not self.tx_beats:
            self.tx_limits = dict(self.limit)
            self.tx_start = cycle
            header = [(data_value >> (32 * n)) & 0xFFFFFFFF for n in range(4)]
            self.env.scoreboard.header_taken(self.name, header)
        self.tx_beats.append((data_value, keep_value))
        if self.tx_bus.tlast.value.binstr == "1":
            beats, self.tx_beats = self.tx_beats, []
            offered, self.tx_offered = self.tx_offered, None
            self.finish_tx(beats, self.tx_start, offered)

    def discard_beat(self, cycle):
        self.tx_offered = None
        if cycle > self.tx_discard + 1 + EVENT_LATENCY:
            self.env.scoreboard.error(f"TX {self.name} cycle {cycle}: beat taken while the link is down or in hot reset")
        if not self.tx_beats and self.tx_bus.tdata.value.is_resolvable:
            self.discard_tx_header(self.tx_bus.tdata.value.integer)
        self.tx_beats = [] if self.tx_bus.tlast.value.binstr == "1" else [(0, 0)]

    def finish_tx(self, beats, cycle, offered=None):
        tlp, dwords, problems = beats_to_tlp(beats)
        for problem in problems:
            self.env.scoreboard.error(f"TX {self.name} cycle {cycle}: {problem} (header {' '.join(f'{d:08x}' for d in dwords)})")
        if tlp is None:
            return
        tlp.offered = cycle if offered is None else offered
        self.tx_log.append((cycle, tlp))

        header_class, data_class, data = tlp_credits(tlp)
        for kind, needed in ((header_class, 1), (data_class, data)):
            if needed == 0:
                continue
            width = CREDIT_WIDTH[kind]
            consumed = (self.consumed[kind] + needed) % (1 << width)
            if not self.infinite[kind]:
                if (self.tx_limits[kind] - consumed) % (1 << width) > 1 << (width - 1):
                    self.env.scoreboard.error(
                        f"TX {self.name} cycle {cycle}: {kind} credit overrun, limit {self.tx_limits[kind]} consumed {consumed}")
                low, high = self.return_delay
                self.returns.append((cycle + self.env.rng.randint(low, high), kind, needed))
            self.consumed[kind] = consumed
        self.env.scoreboard.observe(self.name, tlp, cycle)

