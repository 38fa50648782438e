import logging
from collections import Counter, deque

from cocotbext.pcie.core.tlp import CplStatus, TlpType

from .model import LOCKED_READS, MEMORY_READS, MEMORY_WRITES
from .tlp_stream import apply_care, tlp_diff

SEARCH_DEPTH = 64
PIECE_READS = MEMORY_READS - LOCKED_READS


class ReadRecord:
    """Answers seen on TX X for one forwarded read, for the first invariant."""

    def __init__(self, read):
        self.read = read
        self.remaining = read.byte_count
        self.with_data = 0
        self.closed = False


class Scoreboard:
    """Matches every TLP seen on TX against the model's outcomes and checks the three invariants."""

    def __init__(self, model, memories, log=None):
        self.model = model
        self.memories = memories
        self.log = log or logging.getLogger("cocotb.tb.scoreboard")
        self.errors = []
        self.flush()
        self.matched = Counter()

    def flush(self):
        """Forget every expectation, as after a global reset."""
        self.posted = {"A": deque(), "B": deque()}
        self.posted_total = {"A": 0, "B": 0}  # writes predicted on each TX
        self.posted_seen = {"A": 0, "B": 0}  # writes seen on each TX
        self.completions = {"A": {}, "B": {}}
        self.waiters = {"A": {}, "B": {}}
        self.messages_expected = {"A": Counter(), "B": Counter()}
        self.messages_seen = {"A": Counter(), "B": Counter()}
        self.pieces = {"A": deque(), "B": deque()}  # pieces predicted on each TX, in order
        self.reads = {"A": {}, "B": {}}  # per source side, (requester, tag) -> ReadRecord of the latest read
        self.open_reads = set()
        self.reused = []  # held pieces whose tag was taken again before their answer was seen

    def error(self, text):
        self.errors.append(text)
        self.log.error("%s", text)

    # EXPECTATIONS
    def expect(self, name, outcome):
        peer = self.model.peer(name)
        self.posted[peer].extend(outcome.forwarded)
        self.posted_total[peer] += len(outcome.forwarded)
        if outcome.completion is not None:
            key = (int(outcome.completion.requester_id), outcome.completion.tag)
            self.completions[name].setdefault(key, deque()).append(outcome.completion)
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
        self.model.msg.apply_due(name, self.posted_seen[name])
        queue = self.posted[name]
        if not queue:
            self.error(f"TX {name} cycle {cycle}: write that no RX TLP predicts: {tlp.summary()}")
            return
        if queue[0] == tlp:
            queue.popleft()
            self.matched["write"] += 1
            return
        for index in range(1, min(len(queue), SEARCH_DEPTH)):
            if queue[index] == tlp:
                missing = [queue.popleft() for _ in range(index)]
                queue.popleft()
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
        expected = self.model.piece_request(piece, tlp.tag)
        if expected != tlp:
            self.error(f"TX {name} cycle {cycle}: {piece.summary()} differs: {tlp_diff(expected, tlp)}")
        limit = self.model.tag_limit(name)
        if not 0 <= tlp.tag < limit:
            self.error(f"TX {name} cycle {cycle}: piece tag {tlp.tag} outside 0 to {limit - 1}")
        if self.posted_seen[name] < read.after_writes:
            self.error(f"TX {name} cycle {cycle}: {piece.summary()} passed a posted write received before "
                       f"the read ({self.posted_seen[name]} of {read.after_writes} earlier writes seen)")

        holder = self.model.issue(piece, tlp.tag, cycle)
        if holder is not None:
            self.check_reuse(name, holder, piece, cycle)
        self.matched["piece"] += 1
        self.memories[name].serve(tlp, cycle)

    def check_reuse(self, name, holder, piece, cycle):
        state = holder.state
        text = f"TX {name} cycle {cycle}: tag {piece.tag} given to {piece.summary()} while held by {holder.summary()}"
        if state in ("issued", "orphan"):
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
        if record is not None:
            self.check_answer_total(name, record, tlp, cycle)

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
            expected = apply_care(candidates.popleft(), tlp)
            if not candidates:
                del self.completions[name][key]
            if expected == tlp:
                self.matched["completion"] += 1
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
            read.answer_started = offered
            for piece in read.pieces:
                for reuse in piece.reissued:
                    if reuse < offered:
                        self.error(f"TX {read.destination}: tag {piece.tag} of {piece.summary()} taken again in "
                                   f"cycle {reuse}, before the answer started on TX {name} in cycle {offered}")
                piece.reissued = []
            if expected.after_writes is not None and self.posted_seen[name] < expected.after_writes:
                self.error(f"TX {name} cycle {cycle}: answer to {read.summary()} passed a posted write received "
                           f"before its last far completion ({self.posted_seen[name]} of {expected.after_writes} "
                           f"earlier writes seen)")
        if expected.last:
            read.answer_done = offered
            self.model.answer_sent(read)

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
        for op in getattr(outcome, "peer_writes", ()):
            msg.queue(op, self.posted_total[peer], self.posted_seen[peer])
        msg.release_pending(name)

    def message_write(self, name, tlp, cycle):
        """Take an MSI-X write off TX name; False for any other write."""
        msg = self.model.msg
        if not msg.is_msix(name, tlp):
            return False
        for problem in msg.observe(name, tlp, self.posted_seen[name], cycle):
            self.error(problem)
        self.matched["msix"] += 1
        return True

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
                if allowed and not self.messages_seen[name][code]:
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
