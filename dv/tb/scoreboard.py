import logging
from collections import Counter, deque

from cocotbext.pcie.core.tlp import CplStatus, TlpType

from .model import COMPLETION_TYPES, LOCKED_READS, MEMORY_READS, MEMORY_WRITES
from .tlp_stream import apply_care, header_dwords_to_bytes, tlp_diff, TnbTlp

SEARCH_DEPTH = 64
# Edges from the one that samples an event's input to the last at which a TX header still counts as started.
# The bridge acts on an event two cycles after its input changes, and one cycle after an Initiate FLR
# completion starts or an egress stall arises.
EVENT_LATENCY = 2
CONDITION_LATENCY = 1
CONDITION_EVENTS = (4, 5)
# tready low at the boundary edge or the one before it lets a second chosen header wait in the TX register
# slice behind the TLP on the port.
HELD_EDGES = 2
PORT_HISTORY = 8
# A write received on a failed side this recently may still sit in its receive pipeline, where the
# specification discards it, so it may or may not be counted in CONT_DROPPED.
RX_PIPELINE_CYCLES = 64
PIECE_READS = MEMORY_READS - LOCKED_READS
REAL_AFTER_EVENT = "real data after the event where the synthesized response is owed"


class ReadRecord:
    """Answers seen on TX X for one forwarded read, for the first invariant."""

    def __init__(self, read):
        self.read = read
        self.remaining = read.byte_count
        self.with_data = 0
        self.closed = False
        self.mode = None  # "contained" or "dropped" once an event has decided the answer
        self.real = None  # the answer the model predicted before the event
        self.timeout_real = None  # the timeout answer as the failed side's settings gave it before the event
        self.settle_by = None


class WriteGroup:
    """The TX parts of one posted write received on RX, for containment."""

    def __init__(self, parts, rx_tlp, source):
        self.parts = parts
        self.rx_tlp = rx_tlp
        self.source = source
        self.seen = 0
        self.settle_by = None
        self.destination_failed = False
        self.source_failed = False
        self.event_cycle = None

    @property
    def delivered(self):
        return self.seen == len(self.parts)


class Followers:
    """TLPs from before an event that may still start on one TX after the event's boundary."""

    def __init__(self, boundary, fixed=None):
        self.boundary = boundary
        self.fixed = fixed  # set for a TX cut by its own link, or by the port state of an egress stall
        self.held = False
        self.on_port = None  # start of the TLP presented on the port by the boundary, outside the count
        self.starts = []

    @property
    def allowed(self):
        if self.fixed is not None:
            return self.fixed
        return 2 if self.held else 1


class Scoreboard:
    """Matches every TLP seen on TX against the model's outcomes and checks the three invariants."""

    def __init__(self, model, memories, log=None):
        self.on_initiate_flr = None  # called with (side, cycle) when the completion of an Initiate FLR write is seen
        self.model = model
        self.memories = memories
        self.log = log or logging.getLogger("cocotb.tb.scoreboard")
        self.errors = []
        self.flush()
        self.matched = Counter()
        model.msg.may_start = self.may_start

    def flush(self):
        """Forget every expectation, as after a global reset."""
        self.posted = {"A": deque(), "B": deque()}
        self.posted_total = {"A": 0, "B": 0}  # writes predicted on each TX
        self.posted_seen = {"A": 0, "B": 0}  # writes seen on each TX
        self.posted_started = {"A": 0, "B": 0}  # writes whose header each TX has taken
        self.completions = {"A": {}, "B": {}}
        self.waiters = {"A": {}, "B": {}}
        self.messages_expected = {"A": Counter(), "B": Counter()}
        self.messages_seen = {"A": Counter(), "B": Counter()}
        self.pieces = {"A": deque(), "B": deque()}  # pieces predicted on each TX, in order
        self.reads = {"A": {}, "B": {}}  # per source side, (requester, tag) -> ReadRecord of the latest read
        self.open_reads = set()
        self.reused = []  # held pieces whose tag was taken again before their answer was seen
        self.in_flight = {"A": None, "B": None}  # (cycle, header DWs) of the TLP whose header each TX took last
        self.flush_containment()

    def error(self, text):
        self.errors.append(text)
        self.log.error("%s", text)

    # EXPECTATIONS
    def expect(self, name, outcome):
        peer = self.model.peer(name)
        self.group_write(outcome)
        self.posted[peer].extend(outcome.forwarded)
        self.posted_total[peer] += len(outcome.forwarded)
        if outcome.completion is not None:
            key = (int(outcome.completion.requester_id), outcome.completion.tag)
            self.completions[name].setdefault(key, deque()).append(outcome.completion)
            request = getattr(outcome, "rx_tlp", None)
            if request is not None:
                # kept on the request, so that a test can report its answer against the model
                request.predicted = outcome.completion
            stale = self.reads[name].get(key)
            if stale is not None and stale not in self.open_reads:
                # The host took the tag of a read that was answered or dropped at an event again
                del self.reads[name][key]
        for code in outcome.messages:
            self.messages_expected[name][code] += 1

        if outcome.read is not None:
            read = outcome.read
            read.after_writes = self.posted_total[peer]
            self.pieces[peer].extend(read.pieces)
            record = ReadRecord(read)
            self.reads[name][read.key] = record
            self.open_reads.add(record)

        if outcome.answer:
            # a completion on RX Y ended a read of host X, whose answer leaves on TX X
            read = outcome.answered
            ordered = read.ended == "data" and not read.relaxed
            for index, tlp in enumerate(outcome.answer):
                tlp.read = read
                tlp.after_writes = self.posted_total[peer] if ordered and index == 0 else None
                tlp.last = index == len(outcome.answer) - 1
            self.completions[peer].setdefault(read.key, deque()).extend(outcome.answer)
        self.expect_message(name, outcome)
        if outcome.local_answer:
            self.expect_local_answer(name, outcome)

    def wait_completion(self, name, requester_id, tag, callback):
        key = (int(requester_id), tag)
        if key in self.waiters[name]:
            raise ValueError(f"side {name}: requester {requester_id} tag {tag} already outstanding")
        self.waiters[name][key] = callback

    def cancel_waiters(self):
        for waiters in self.waiters.values():
            for callback in list(waiters.values()):
                callback(None)
            waiters.clear()

    # OBSERVATIONS
    def observe(self, name, tlp, cycle):
        kind = (tlp.fmt, tlp.type)
        self.in_flight[name] = None
        self.note_start(name, cycle, getattr(tlp, "offered", cycle))
        if tlp.is_message():
            self.observe_message(name, tlp, cycle)
        elif kind in MEMORY_WRITES:
            self.observe_write(name, tlp, cycle)
        elif tlp.is_completion():
            self.observe_completion(name, tlp, cycle)
        elif kind in PIECE_READS:
            self.observe_piece(name, tlp, cycle)
        else:
            self.error(f"TX {name} cycle {cycle}: unexpected TLP {tlp.summary()}")

    def observe_write(self, name, tlp, cycle):
        if self.message_write(name, tlp, cycle):
            return
        self.memories[name].write(tlp)
        self.posted_seen[name] += 1
        self.model.msg.apply_due(name, self.started(name))
        if self.optional[name] and self.observe_optional_write(name, tlp, cycle):
            return
        queue = self.posted[name]
        if queue and self.optional[name]:
            # a newer write went first, so the older ones from before the event are dropped
            self.drop_optional(name, len(self.optional[name]))
        if not queue:
            self.error(f"TX {name} cycle {cycle}: write that no RX TLP predicts: {tlp.summary()}")
            return
        if queue[0] == tlp:
            queue.popleft().group.seen += 1
            self.matched["write"] += 1
            return
        for index in range(1, min(len(queue), SEARCH_DEPTH)):
            if queue[index] == tlp:
                missing = [queue.popleft() for _ in range(index)]
                queue.popleft().group.seen += 1
                self.error(f"TX {name} cycle {cycle}: write out of order, {index} earlier write(s) not seen yet, "
                           f"first of them {missing[0].summary()}")
                return
        expected = queue.popleft()
        self.error(f"TX {name} cycle {cycle}: write differs from the next expected one: {tlp_diff(expected, tlp)}")

    def observe_piece(self, name, tlp, cycle):
        """A memory read on TX Y: the next piece of the oldest forwarded read from host X."""
        queue = self.pieces[name]
        # pieces of a read ended early need not be sent at all
        while queue and queue[0].read.ended and (queue[0].address, queue[0].length) != (tlp.address, tlp.length):
            queue.popleft()
        if not queue:
            self.error(f"TX {name} cycle {cycle}: read request that no window read predicts: {tlp.summary()}")
            self.memories[name].serve(tlp, cycle)
            return

        piece = queue.popleft()
        read = piece.read
        built_before_event = False
        if read.settle_by is not None:
            built_before_event = self.may_start(name, cycle, read.settle_by)
            if not built_before_event:
                self.error(f"TX {name} cycle {cycle}: {piece.summary()} sent after the containment event, and not as "
                           f"a TLP that may follow on TX {name} after cycle {read.settle_by}")
        expected = self.model.piece_request(piece, tlp.tag, built_before_event)
        if expected != tlp:
            self.error(f"TX {name} cycle {cycle}: {piece.summary()} differs: {tlp_diff(expected, tlp)}")
        limit = self.model.tag_limit(name)
        if not 0 <= tlp.tag < limit:
            self.error(f"TX {name} cycle {cycle}: piece tag {tlp.tag} outside 0 to {limit - 1}")
        if self.posted_seen[name] < read.after_writes:
            self.error(f"TX {name} cycle {cycle}: {piece.summary()} passed a posted write received before "
                       f"the read ({self.posted_seen[name]} of {read.after_writes} earlier writes seen)")

        holder = self.model.issue(piece, tlp.tag, cycle, expected.requester_id)
        if holder is not None:
            self.check_reuse(name, holder, piece, cycle)
        self.matched["piece"] += 1
        self.memories[name].serve(tlp, cycle)

    def check_reuse(self, name, holder, piece, cycle):
        state = holder.state
        text = f"TX {name} cycle {cycle}: tag {piece.tag} given to {piece.summary()} while held by {holder.summary()}"
        if state == "orphan" and holder.abandoned and holder.event_held:
            # held across an event until its timeout and quarantine, as no completion will come
            if cycle < self.model.quarantine_end(holder):
                self.error(f"{text}, before its quarantine ended at cycle {self.model.quarantine_end(holder)}")
        elif state in ("issued", "orphan"):
            self.error(text)
        elif state == "failed" or (state == "complete" and holder.index == 0):
            # held until the answer has started on TX X, which may be seen there after this cycle
            started = holder.read.answer_started
            if started is None:
                holder.reissued.append(cycle)
                self.reused.append(holder)
            elif cycle < started:
                self.error(f"{text}, before the answer started on TX {holder.read.source} in cycle {started}")
        elif state in ("quarantine", "dead") and cycle < self.model.quarantine_end(holder):
            self.error(f"{text}, before its quarantine ended at cycle {self.model.quarantine_end(holder)}")

    def observe_completion(self, name, tlp, cycle):
        key = (int(tlp.requester_id), tlp.tag)
        offered = getattr(tlp, "offered", cycle)
        record = self.reads[name].get(key)
        answered = record if record is not None and record.closed else None
        if answered is not None:
            record = None
        if record is not None and record.mode is not None:
            if self.observe_contained_answer(name, record, tlp, cycle):
                return
        if record is not None:
            self.check_answer_total(name, record, tlp, cycle)
        if not self.completions[name].get(key) and self.optional_completions[name].get(key):
            if self.observe_optional_completion(name, key, tlp, cycle):
                return

        candidates = self.completions[name].get(key)
        if not candidates and record is not None and record.read.timeout_window and record.read.ended in (None, "timeout"):
            candidates = self.timeout_answer(name, record.read, offered, cycle)
        waiter = self.waiters[name].pop(key, None)

        if not candidates:
            if record is not None:
                self.error(f"TX {name} cycle {cycle}: answer to {record.read.summary()} before the model ends the "
                           f"read (pieces {[piece.state for piece in record.read.pieces]}): {tlp.summary()}")
            elif answered is not None and key not in self.waiters[name] and waiter is None:
                self.error(f"TX {name} cycle {cycle}: {tlp.summary()} after {answered.read.summary()} was "
                           f"answered in full (invariant 1)")
            else:
                self.error(f"TX {name} cycle {cycle}: completion that no request predicts: {tlp.summary()}")
        else:
            expected, problem = self.model.answer_choice(candidates.popleft(), tlp, cycle)
            if problem:
                self.error(f"TX {name} cycle {cycle}: {problem}")
            expected = apply_care(expected, tlp)
            if not candidates:
                del self.completions[name][key]
            if expected == tlp:
                self.matched["completion"] += 1
                if getattr(expected, "initiates_flr", None) and self.on_initiate_flr is not None:
                    self.on_initiate_flr(name, cycle)
            else:
                self.error(f"TX {name} cycle {cycle}: completion differs: {tlp_diff(expected, tlp)}")
            read = getattr(expected, "read", None)
            if read is not None:
                self.answer_progress(name, read, expected, offered, cycle)
        if waiter is not None:
            waiter(tlp)

    def check_answer_total(self, name, record, tlp, cycle):
        """First invariant: completions totalling the byte count, or one status completion, never both."""
        read = record.read
        if tlp.fmt_type == TlpType.CPL_DATA and tlp.status == CplStatus.SC:
            byte_count = tlp.byte_count or 0x1000
            if byte_count != record.remaining:
                self.error(f"TX {name} cycle {cycle}: answer to {read.summary()} with Byte Count {byte_count} "
                           f"while {record.remaining} bytes remain (invariant 1)")
            carried = 4 * tlp.length - (tlp.lower_address & 0x3)
            record.remaining -= min(carried, record.remaining)
            record.with_data += 1
            record.closed = record.remaining == 0
        else:
            if record.with_data:
                self.error(f"TX {name} cycle {cycle}: {tlp.summary()} after {record.with_data} completions with "
                           f"data for {read.summary()} (invariant 1)")
            record.closed = True
        if record.closed:
            self.open_reads.discard(record)

    def timeout_answer(self, name, read, offered, cycle):
        answer = self.model.timeout_answer(read)
        after, by = read.timeout_window
        if not after < offered <= by + self.model.timeout_slack:
            self.error(f"TX {name} cycle {cycle}: synthesized answer to {read.summary()} offered in cycle {offered}, "
                       f"expected after {after} and by {by} plus {self.model.timeout_slack} cycles")
        for index, tlp in enumerate(answer):
            tlp.read = read
            tlp.after_writes = None
            tlp.last = index == len(answer) - 1
        queue = self.completions[name].setdefault(read.key, deque())
        queue.extend(answer)
        return queue

    def answer_progress(self, name, read, expected, offered, cycle):
        if read.answer_started is None:
            self.answer_start(name, read, offered)
            if expected.after_writes is not None and self.posted_seen[name] < expected.after_writes:
                self.error(f"TX {name} cycle {cycle}: answer to {read.summary()} passed a posted write received "
                           f"before its last far completion ({self.posted_seen[name]} of {expected.after_writes} "
                           f"earlier writes seen)")
        if expected.last:
            read.answer_done = offered
            self.model.answer_sent(read)

    def answer_start(self, name, read, cycle):
        """The first completion of the answer to read started on TX name in cycle, which frees the tag of its first
        piece, so a reuse of a piece's tag before that cycle is an error."""
        read.answer_started = cycle
        for piece in read.pieces:
            for reuse in piece.reissued:
                if reuse < cycle:
                    self.error(f"TX {read.destination}: tag {piece.tag} of {piece.summary()} taken again in "
                               f"cycle {reuse}, before the answer started on TX {name} in cycle {cycle}")
            piece.reissued = []

    def observe_message(self, name, tlp, cycle):
        code = tlp.message_code
        allowed = self.messages_expected[name][code]
        if self.messages_seen[name][code] >= allowed:
            self.error(f"TX {name} cycle {cycle}: message {code:#x} beyond the {allowed} the model allows: {tlp.summary()}")
        self.messages_seen[name][code] += 1
        expected = self.model.error_message(name, code)
        if expected != tlp:
            self.error(f"TX {name} cycle {cycle}: message differs: {tlp_diff(expected, tlp)}")
        else:
            self.matched["message"] += 1

    # DOORBELLS, SCRATCHPADS AND MSI-X
    def expect_message(self, name, outcome):
        """Queue the peer writes of an RX TLP and send the PBA vectors its side may now send."""
        msg = self.model.msg
        peer = self.model.peer(name)
        for op in outcome.peer_writes:
            msg.queue(op, self.posted_total[peer], self.started(peer))
        msg.release_pending(name)

    def started(self, name):
        """Writes counted as started on TX name. A write dropped behind the event counts once it is given up."""
        return max(self.posted_started[name], self.posted_seen[name])

    def header_taken(self, name, dwords):
        """TX name took a header beat. A posted write other than an MSI-X write has started, so the peer writes
        behind it are applied now (interface specification, Doorbells, scratchpads and MSI-X)."""
        self.in_flight[name] = (self.model.now, list(dwords))
        size = 4 if dwords[0] >> 29 & 1 else 3
        try:
            header = TnbTlp.unpack_header(header_dwords_to_bytes(dwords[:size]))
        except Exception:  # unknown Fmt and Type, reported when the TLP ends
            return
        if (header.fmt, header.type) not in MEMORY_WRITES or self.model.msg.is_msix(name, header):
            return
        self.posted_started[name] = self.started(name) + 1
        self.model.msg.apply_due(name, self.posted_started[name])

    def message_write(self, name, tlp, cycle):
        """Take an MSI-X write off TX name; False for any other write."""
        msg = self.model.msg
        if not msg.is_msix(name, tlp):
            return False
        for problem in msg.observe(name, tlp, self.posted_seen[name], cycle):
            self.error(problem)
        self.matched["msix"] += 1
        return True

    # CONTAINMENT
    def flush_containment(self):
        self.optional = {"A": deque(), "B": deque()}  # TX parts of writes from before an event, in order
        self.event_groups = []
        self.optional_completions = {"A": {}, "B": {}}
        self.messages_waived = {"A": Counter(), "B": Counter()}
        self.tx_cuts = {"A": 0, "B": 0}  # writes cut on a failed TX, which may or may not be counted
        self.events = []
        self.followers = {"A": {}, "B": {}}  # per TX, event boundary -> Followers
        self.port_watch = {"A": [], "B": []}  # Followers whose boundary edge has not been sampled yet
        self.port_holds = {"A": deque(maxlen=PORT_HISTORY), "B": deque(maxlen=PORT_HISTORY)}  # edges, tready low

    def group_write(self, outcome):
        if outcome.forwarded:
            group = WriteGroup(list(outcome.forwarded), getattr(outcome, "rx_tlp", None), getattr(outcome, "source", None))
            for index, tlp in enumerate(outcome.forwarded):
                tlp.group = group
                tlp.part = index

    def expect_local_answer(self, name, outcome):
        read = outcome.answered
        for index, tlp in enumerate(outcome.local_answer):
            tlp.read = read
            tlp.after_writes = None
            tlp.last = index == len(outcome.local_answer) - 1
        record = ReadRecord(read)
        self.reads[name][read.key] = record
        self.open_reads.add(record)
        self.completions[name].setdefault(read.key, deque()).extend(outcome.local_answer)

    # A TLP presented on a TX by an event's boundary has begun and is finished whenever tready takes it. Behind
    # it only TLPs the egress had already chosen may still start after the boundary: one, or two while tready
    # was low at the boundary. A TX cut by a link down or hot reset of its own side starts none, not even the
    # TLP on its port, and after an egress stall the number the stalled port allows counts that TLP too.
    def note_port(self, name, cycle, held):
        """TX name at one edge; held when tready was low."""
        watch = self.port_watch[name]
        if held:
            self.port_holds[name].append(cycle)
            for entry in watch:
                if entry.boundary - HELD_EDGES < cycle <= entry.boundary:
                    entry.held = True
        if watch and any(entry.boundary <= cycle for entry in watch):
            self.port_watch[name] = [entry for entry in watch if entry.boundary > cycle]

    def note_start(self, name, cycle, offered):
        """A header taken at edge cycle on TX name, first presented at edge offered."""
        for entry in self.followers[name].values():
            if cycle <= entry.boundary:
                continue
            begun = offered <= entry.boundary and entry.on_port is None and not entry.starts
            if begun and entry.fixed is None:
                entry.on_port = cycle
            elif len(entry.starts) < entry.allowed:
                entry.starts.append(cycle)

    def may_start(self, name, cycle, settle_by):
        entry = self.followers[name].get(settle_by)
        return cycle <= settle_by or (entry is not None and (cycle == entry.on_port or cycle in entry.starts))

    def contain(self, codes, cycle, latest=None, follow=None):
        """An event of the sides in codes: what was in flight may now go either way, within the rules.

        latest is the edge by which the event's input or condition was seen, the next edge by default. follow
        maps a TX side to the number of TLPs from before the event that may still start there after the
        boundary, where the port state of an egress stall decides it."""
        latency = CONDITION_LATENCY if all(code in CONDITION_EVENTS for code in codes.values()) else EVENT_LATENCY
        settle_by = (cycle if latest is None else latest) + latency
        self.events.append((cycle, settle_by, dict(codes)))
        follow = follow or {}
        for name in ("A", "B"):
            fixed = follow.get(name, 0 if codes.get(name) in (1, 2) else None)
            if settle_by in self.followers[name]:
                continue
            entry = Followers(settle_by, fixed)
            entry.held = any(settle_by - HELD_EDGES < edge <= settle_by for edge in self.port_holds[name])
            self.followers[name][settle_by] = entry
            if fixed is None:
                self.port_watch[name].append(entry)
        for name in ("A", "B"):
            for tlp in self.posted[name]:
                group = tlp.group
                if group.settle_by is None:
                    group.settle_by = settle_by
                    group.event_cycle = cycle
                    group.destination_failed = name in codes
                    group.source_failed = self.model.peer(name) in codes
                    self.event_groups.append(group)
            self.optional[name].extend(self.posted[name])
            self.posted[name].clear()

        for record in list(self.open_reads):
            read = record.read
            self.model.contain_read(read, codes)
            if read.settle_by is None:
                read.settle_by = settle_by
            source = read.source
            predicted = self.completions[source].pop(read.key, None) or record.timeout_real
            record.timeout_real = None
            started = record.with_data or (read.answer_started is not None and read.answer_started <= settle_by)
            record.real = predicted
            record.settle_by = settle_by
            if source in codes:
                record.mode = "dropped"
                self.open_reads.discard(record)
            elif started:
                if predicted:
                    self.completions[source][read.key] = predicted
            else:
                record.mode = "contained"
                answer = self.model.contained_answer(read)
                for index, tlp in enumerate(answer):
                    tlp.read = read
                    tlp.after_writes = None
                    tlp.last = index == len(answer) - 1
                self.completions[source][read.key] = deque(answer)

        for name in codes:
            waiting = self.completions[name]
            # a covered Initiate FLR completion waits out the reset, but not a link down or hot reset
            cut = codes[name] in (1, 2)
            kept = set() if cut else {key for key, queue in waiting.items()
                                      if queue and all(getattr(tlp, "survives_event", False) for tlp in queue)}
            for key in list(waiting):
                if key not in kept and not any(getattr(tlp, "read", None) is not None for tlp in waiting[key]):
                    self.optional_completions[name][key] = (waiting.pop(key), settle_by)
            self.messages_waived[name] = Counter(self.messages_expected[name])
            self.model.msg.cut(name, settle_by)
            for key, callback in list(self.waiters[name].items()):
                if key not in kept:
                    callback(None)
                    del self.waiters[name][key]

    def keep_timeout_answers(self, codes, boundary):
        """Called before the model resets the failed sides. A timeout answer to a read of a failed side is built
        only when it is seen on TX, yet it may have begun by the event's boundary and then be sent whole, so it
        is built now with the Completer ID and ALL_ONES that the side holds before its reset."""
        for record in self.open_reads:
            read = record.read
            if read.source not in codes or read.timeout_window is None or read.ended not in (None, "timeout"):
                continue
            if read.timeout_window[0] >= boundary:
                continue
            if self.completions[read.source].get(read.key):
                continue
            answer = self.model.contained_answer(read)
            for index, tlp in enumerate(answer):
                tlp.read = read
                tlp.after_writes = None
                tlp.last = index == len(answer) - 1
            record.timeout_real = deque(answer)

    def observe_optional_write(self, name, tlp, cycle):
        queue = self.optional[name]
        for index, candidate in enumerate(queue):
            if candidate == tlp:
                break
        else:
            return False
        if index:
            self.drop_optional(name, index)
        queue.popleft()
        group = candidate.group
        late = not self.may_start(name, cycle, group.settle_by)
        if candidate.part == 0 and late:
            self.error(f"TX {name} cycle {cycle}: write from before the event in cycle {group.event_cycle} started "
                       f"after cycle {group.settle_by}, and not as a TLP that may follow: {tlp.summary()}")
        elif candidate.part and late and group.destination_failed:
            self.error(f"TX {name} cycle {cycle}: second part of a split write sent to the failed side after the "
                       f"event in cycle {group.event_cycle}: {tlp.summary()}")
        elif candidate.part and group.seen != candidate.part:
            self.error(f"TX {name} cycle {cycle}: second part of a split write without its first: {tlp.summary()}")
        group.seen += 1
        self.matched["write"] += 1
        return True

    def drop_optional(self, name, count):
        """The oldest count parts can no longer arrive, because a later write has."""
        for _ in range(count):
            self.optional[name].popleft()
            self.posted_seen[name] += 1

    def observe_contained_answer(self, name, record, tlp, cycle):
        """First completion of a read outstanding at an event; True when it has been dealt with here."""
        real = record.real
        mode = record.mode
        if real and self.may_start(name, cycle, record.settle_by) and apply_care(real[0], tlp) == tlp:
            # the answer started by the event, so it is the real one
            self.completions[name][record.read.key] = real
            record.mode = None
            if mode == "dropped":
                self.check_answer_total(name, record, tlp, cycle)
                # the answer has started, which frees the tag of its first piece
                self.answer_progress(name, record.read, real.popleft(), getattr(tlp, "offered", cycle), cycle)
                self.matched["completion"] += 1
                if not real:
                    del self.completions[name][record.read.key]
                else:
                    self.optional_completions[name][record.read.key] = (self.completions[name].pop(record.read.key),
                                                                       record.settle_by)
                return True
            return False
        if mode == "dropped":
            self.error(f"TX {name} cycle {cycle}: answer to {record.read.summary()}, a read of the failed side, "
                       f"after the event: {tlp.summary()}")
            return True
        if real and real[0].status == CplStatus.SC and apply_care(real[0], tlp) == tlp:
            # The rest of the real answer is then matched as usual, so this shows once per read.
            self.error(f"TX {name} cycle {cycle}: {REAL_AFTER_EVENT} for {record.read.summary()}, whose first "
                       f"completion had not started by cycle {record.settle_by}: {tlp.summary()}")
            self.completions[name][record.read.key] = real
            record.mode = None
            return False
        if real and real[0].status != CplStatus.SC and apply_care(real[0], tlp) == tlp:
            # a far error answer that was waiting is an equally good single answer
            self.completions[name][record.read.key] = real
        record.mode = None
        return False

    def observe_optional_completion(self, name, key, tlp, cycle):
        queue, settle_by = self.optional_completions[name][key]
        # a completion held through an Initiate FLR reset may come after it, or never
        want, problem = self.model.answer_choice(queue[0], tlp, cycle)
        held = getattr(queue[0], "held", None)
        if (held or self.may_start(name, cycle, settle_by)) and apply_care(want, tlp) == tlp:
            if held and problem:
                self.error(f"TX {name} cycle {cycle}: {problem}")
            queue.popleft()
            if not queue:
                del self.optional_completions[name][key]
            self.matched["completion"] += 1
            return True
        self.error(f"TX {name} cycle {cycle}: completion toward the failed side after the event: {tlp.summary()}")
        del self.optional_completions[name][key]
        return True

    def tx_cut(self, name, dwords):
        """A TLP cut short on the TX of a side whose link went down or that entered hot reset. Its header was taken,
        so a completion cut this way has started its read's answer (interface specification, Reads through a
        window, Pieces), and the tag of the read's first piece may be taken again from the cycle TX took that
        header."""
        taken = self.in_flight[name]
        self.in_flight[name] = None
        if dwords and (dwords[0] >> 24) & 0xDF == 0x40:
            self.tx_cuts[name] += 1
        if not dwords or ((dwords[0] >> 29) & 0x7, (dwords[0] >> 24) & 0x1F) not in COMPLETION_TYPES:
            return
        try:
            header = TnbTlp.unpack_header(header_dwords_to_bytes(dwords[:3]))
        except Exception:  # a header the Tlp class cannot parse answers no read
            return
        record = self.reads[name].get((int(header.requester_id), header.tag))
        if record is None or record.closed or record.read.answer_started is not None:
            return
        # A header taken while the link was already down reaches here without a header_taken call.
        cycle = taken[0] if taken is not None and taken[1][:3] == list(dwords[:3]) else self.model.now
        self.answer_start(name, record.read, cycle)

    def settle(self):
        """Everything from before the events has arrived or never will: drop the rest and adopt the far memories."""
        for name in ("A", "B"):
            self.drop_optional(name, len(self.optional[name]))
            self.optional_completions[name].clear()
        self.resync_memory()

    def dropped_bounds(self):
        """(low, high) of the writes from before the events that CONT_DROPPED may count."""
        low = high = 0
        for group in self.event_groups:
            if group.delivered:
                continue
            rx = group.rx_tlp
            received = getattr(rx, "rx_cycle", None)
            if received is None:
                continue  # never reached the bridge
            whole = getattr(rx, "rx_end", None) is not None
            if group.seen:
                low += 1  # the first part started, so the second was dropped on purpose
            elif whole and (not group.source_failed or group.event_cycle - received > RX_PIPELINE_CYCLES):
                low += 1
            high += 1
        # a write cut on a failed TX had started, so it is not counted, and it may be one counted above
        cuts = self.tx_cuts["A"] + self.tx_cuts["B"]
        low = max(0, low - cuts)
        high += cuts + self.model.cont.dropped_possible
        return low, high

    def settle_dropped(self):
        """CONT_DROPPED was read or cleared, so the writes lost so far are accounted for."""
        self.event_groups = []
        self.tx_cuts = {"A": 0, "B": 0}

    # STATUS
    def outstanding(self):
        """What the model predicts and TX has not shown yet."""
        missing = []
        for name in ("A", "B"):
            if self.posted[name]:
                missing.append(f"TX {name}: {len(self.posted[name])} write(s), next {self.posted[name][0].summary()}")
            count = sum(len(queue) for queue in self.completions[name].values())
            if count:
                first = next(iter(self.completions[name].values()))[0]
                missing.append(f"TX {name}: {count} completion(s), one is {first.summary()}")
            for code, allowed in self.messages_expected[name].items():
                if allowed > self.messages_waived[name][code] and not self.messages_seen[name][code]:
                    missing.append(f"TX {name}: message {code:#x} predicted {allowed} time(s), none seen")
            pieces = [piece for piece in self.pieces[name] if not piece.read.ended]
            if pieces:
                missing.append(f"TX {name}: {len(pieces)} piece(s), next {pieces[0].summary()}")
        if self.open_reads:
            waiting = [record.read for record in self.open_reads]
            missing.append(f"{len(waiting)} read(s) not answered, one is {waiting[0].summary()} with pieces "
                           f"{[piece.state for piece in waiting[0].pieces]}")
        missing += self.model.msg.outstanding()
        return missing

    def read_problems(self):
        """Checks that can only be settled at the end of a test."""
        problems = [f"tag {piece.tag} of {piece.summary()} taken again in cycle {piece.reissued[0]} and the answer "
                    f"never started" for piece in self.reused if piece.reissued]
        return problems + [f"ambiguous stimulus: {text}" for text in self.model.ambiguous]

    def memory_differences(self):
        found = []
        for name in ("A", "B"):
            for address, want, seen in self.memories[name].differences(self.model.memory[name]):
                want_text = "unwritten" if want is None else f"{want:#04x}"
                seen_text = "unwritten" if seen is None else f"{seen:#04x}"
                found.append(f"far memory {name} at {address:#x}: expected {want_text} seen {seen_text}")
        return found

    def resync_memory(self):
        """After a global reset, writes lost in flight are legal, so the model adopts what arrived."""
        for name in ("A", "B"):
            self.model.memory[name] = dict(self.memories[name].data)
