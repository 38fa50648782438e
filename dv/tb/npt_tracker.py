from collections import Counter, deque

from cocotbext.pcie.core.tlp import CplStatus, TlpType

from .npt_model import (
    ANSWER_CA, ANSWER_DATA, ANSWER_NAMES, ANSWER_SYNTH, ANSWER_UR, BEAT_DW, CPL_DESC,
    answer_tlps, timeout_ceiling, timeout_floor, word_dwords,
)
from .tlp_stream import TnbTlp, header_dwords_to_bytes, tlp_diff

# Latency allowances of the unit's outputs, in cycles. The specification gives none, so these are
# generous bounds that only catch a pulse that never comes.
UNEXP_LIMIT = 16  # completion header to o_unexp_valid
ABANDON_LIMIT = 4  # end of a read to o_np_abandon
TIMEOUT_SLACK = 8  # expiry to descriptor push

ACCEPT, ACCEPT_ERROR, UNEXPECTED, SILENT, RACY = "accepted", "error status", "unexpected", "orphan drop", "racy"


class CheckFailure(AssertionError):
    pass


class Tracker:
    """Reference model of the tag tracker of one direction, with the checks made on its outputs."""

    def __init__(self, env):
        self.env = env
        self.log = env.log
        self.holders = {}  # tag -> last piece issued on it
        self.reads = []
        self.unexp = deque()  # parts that must raise o_unexp_valid, in order
        self.racy = []  # parts that raise o_unexp_valid only if their read times out
        self.racy_required = []  # racy parts that lost to the timeout and were not logged yet
        self.by_key = {}  # (requester, tag) -> read whose answer is being sent
        self.live = set()  # started pieces that may still time out
        self.abandons = []  # (read, deadline, cycle of its end)
        self.stats = Counter()
        self.errors = []
        self.max_errors = 5
        self.allow_racy = False
        self.abandon_latency = []

    # FAILURES
    def fail(self, text):
        message = f"cycle {self.env.cycle}: {text}"
        self.errors.append(message)
        self.log.error("%s", message)
        if len(self.errors) >= self.max_errors:
            raise CheckFailure(f"{len(self.errors)} check failures, first: {self.errors[0]}")

    # TAG STATE
    def releasable(self, piece, cycle):
        """Whether the specification allows the piece's tag to be used again by this cycle."""
        read = piece.read
        if not read.ended():
            # A piece whose data is all in may be freed as soon as another piece of its read times out, ahead of
            # the descriptor. The specification does not say whether that is allowed, so it is accepted.
            return piece.complete_cycle is not None and not piece.first and self.may_have_timed_out(read, cycle)
        needs_answer = piece.first or read.kind == ANSWER_DATA or piece.error_piece
        if needs_answer and (read.head_pop_cycle is None or cycle <= read.head_pop_cycle):
            return False
        if piece.timed_out:
            return cycle > piece.start_cycle + 2 * timeout_floor(piece.timeout_us)
        if piece.complete_cycle is not None:
            return True
        if piece.start_cycle is None:
            return False
        if piece.far_done_cycle is not None and piece.far_done_cycle < cycle:
            return True
        return cycle > piece.start_cycle + timeout_floor(piece.timeout_us)

    def held_reason(self, piece):
        read = piece.read
        if not read.ended():
            return f"{piece.label()} is outstanding"
        if read.head_pop_cycle is None:
            return f"{piece.label()} belongs to a read whose descriptor has not left the Cpl queue"
        if piece.timed_out:
            return f"{piece.label()} timed out and is in quarantine until more than 2T after its start"
        return f"{piece.label()} is an orphan whose last part has not arrived"

    def tag_limit(self):
        return self.env.tags if self.env.ext_tag else self.env.short_tags

    def check_ready(self, tag, cycle):
        if tag >= self.tag_limit():
            self.fail(f"o_tag shows tag {tag} ready while far Extended Tag is {int(self.env.ext_tag)}")
            return
        holder = self.holders.get(tag)
        if holder is not None and not self.releasable(holder, cycle):
            self.fail(f"o_tag shows tag {tag} ready while held: {self.held_reason(holder)} "
                      "(interface specification, Reads through a window, Pieces)")

    def on_issue(self, piece, tag, cycle):
        if tag >= self.tag_limit():
            self.fail(f"{piece.read.label()} piece {piece.index} issued on tag {tag} with far Extended Tag "
                      f"{int(self.env.ext_tag)} (interface specification, Pieces)")
        holder = self.holders.get(tag)
        if holder is not None and not self.releasable(holder, cycle):
            self.fail(f"tag {tag} issued again while held: {self.held_reason(holder)}")
        read = piece.read
        piece.tag = tag
        piece.issue_cycle = cycle
        read.issued += 1
        if read.ended() or read.abandon_cycle is not None:
            piece.orphan = True
            self.stats["orphan issues"] += 1
            ended = read.end_cycle if read.end_cycle is not None else read.desc_cycle
            if ended is not None and cycle - ended > ABANDON_LIMIT:
                self.fail(f"{piece.label()} of {read.label()} issued {cycle - ended} cycles after its read ended "
                          "(interface specification, Answers to host X: pieces not yet sent are not sent)")
        self.holders[tag] = piece
        self.stats["pieces"] += 1

    def on_started(self, piece, cycle):
        piece.start_cycle = cycle
        piece.timeout_us = self.env.timeout_us
        if not piece.orphan and not piece.read.ended():
            self.live.add(piece)

    # COMPLETION PARTS
    def may_have_timed_out(self, read, cycle):
        for piece in read.pieces:
            if (piece.start_cycle is not None and piece.complete_cycle is None and piece.remaining
                    and cycle - piece.start_cycle > timeout_floor(piece.timeout_us)):
                return True
        return False

    def classify(self, part, cycle):
        env = self.env
        tlp = part.tlp
        tag = tlp.tag
        kind = (tlp.fmt, tlp.type)
        error_status = kind == TlpType.CPL.value and int(tlp.status) in (CplStatus.UR, CplStatus.CA)
        data_status = kind == TlpType.CPL_DATA.value and int(tlp.status) == CplStatus.SC
        good = (error_status or data_status) and int(tlp.requester_id) == env.far_id
        piece = self.holders.get(tag) if tag < self.env.tags else None
        if piece is None:
            return UNEXPECTED, None
        read = piece.read

        if read.ended():
            if piece.timed_out:
                return UNEXPECTED, piece
            if piece.complete_cycle is None and (piece.orphan or read.end_kind is not None or read.kind is not None):
                uncertain = read.kind == ANSWER_SYNTH and not any(p.timed_out for p in read.pieces)
                if not good or uncertain:
                    self.fail(f"stimulus is ambiguous under the specification: {part.describe()} for an ended read")
                return SILENT, piece
            return UNEXPECTED, piece
        if piece.orphan:
            return SILENT, piece
        if not piece.remaining:
            return UNEXPECTED, piece
        if not good:
            return UNEXPECTED, piece
        if self.may_have_timed_out(read, cycle):
            final = data_status and self.delivered(piece, tlp) == piece.remaining
            if not (self.allow_racy and len(read.pieces) == 1 and final and piece.next_byte == piece.first_byte):
                self.fail(f"stimulus is ambiguous: {part.describe()} arrives after {read.label()} may have timed out")
            return RACY, piece
        if error_status:
            return ACCEPT_ERROR, piece
        if tlp.lower_address != piece.next_byte & 0x7F or tlp.byte_count != piece.remaining:
            return UNEXPECTED, piece
        return ACCEPT, piece

    @staticmethod
    def delivered(piece, tlp):
        end = min((piece.next_byte // 4 + tlp.length) * 4 - 1, piece.last_byte)
        return end - piece.next_byte + 1

    def on_part(self, part, cycle):
        part.cycle = cycle
        outcome, piece = self.classify(part, cycle)
        part.outcome = outcome
        part.target = piece
        self.stats[f"parts {outcome}"] += 1
        if part.piece is not None and part.final:
            part.piece.far_done_cycle = cycle
        if outcome == UNEXPECTED:
            self.unexp.append(part)
            return
        if outcome == SILENT:
            return
        read = piece.read
        if outcome == ACCEPT_ERROR:
            read.end_kind = ANSWER_UR if int(part.tlp.status) == CplStatus.UR else ANSWER_CA
            read.end_cycle = cycle
            read.end_piece = piece
            piece.error_piece = True
            piece.complete_cycle = cycle
            piece.remaining = 0
            self.end_read(read, cycle)
            return
        if outcome == RACY:
            self.racy.append(part)
        delivered = self.delivered(piece, part.tlp)
        piece.next_byte += delivered
        piece.remaining -= delivered
        if part.tlp.ep:
            read.poisoned = True
        read.last_stamp = part.stamp
        read.last_part_cycle = cycle

    def on_part_done(self, part, cycle):
        part.done_cycle = cycle
        piece = part.target
        if piece is None or part.outcome not in (ACCEPT, RACY):
            return
        if part.abort:
            # the receive pipeline withdrew the part, so the piece waits for its timeout
            piece.remaining = piece.bytes
            piece.next_byte = piece.first_byte
            self.stats["aborted parts"] += 1
            return
        if piece.remaining == 0 and piece.complete_cycle is None:
            piece.complete_cycle = cycle
            self.live.discard(piece)

    def end_read(self, read, cycle):
        """A far error or a timeout ended the read. Its other pieces become orphans."""
        for piece in read.pieces:
            self.live.discard(piece)
            if piece.tag is not None and piece.complete_cycle is None and not piece.timed_out:
                piece.orphan = True
        egress = self.env.egress
        if egress.current is read and egress.unissued(read) and read.abandon_cycle is None:
            self.abandons.append((read, cycle + ABANDON_LIMIT, cycle))

    # UNEXPECTED COMPLETIONS
    def on_unexp(self, word, cycle):
        if self.unexp and self.unexp[0].header == word:
            part = self.unexp.popleft()
            self.stats["unexpected logged"] += 1
            return
        for part in self.racy + self.racy_required:
            if part.header == word and not getattr(part, "logged", False):
                part.logged = True
                self.stats["racy logged"] += 1
                return
        wanted = self.unexp[0].describe() if self.unexp else "none"
        dwords = " ".join(f"{dword:08x}" for dword in word_dwords(word))
        self.fail(f"o_unexp_valid with header {dwords}, expected next: {wanted}")

    # DESCRIPTORS
    def on_desc(self, word, cycle):
        desc = CPL_DESC.unpack(word)
        tag = desc["head_tag"]
        kind = desc["kind"]
        piece = self.holders.get(tag)
        if piece is None or not piece.first or piece.read.kind is not None:
            self.fail(f"descriptor {desc} names head tag {tag}, which holds no read waiting for its answer")
            return None
        read = piece.read
        self.stats[f"answers {ANSWER_NAMES[kind]}"] += 1

        if read.end_kind is not None:
            want = read.end_kind
            why = f"{ANSWER_NAMES[want]} completion accepted at cycle {read.end_cycle}"
        elif read.complete() and all(p.complete_cycle < cycle for p in read.pieces) and kind != ANSWER_SYNTH:
            want = ANSWER_DATA
            why = "every piece complete"
        elif kind == ANSWER_SYNTH:
            want = ANSWER_SYNTH
            why = "a piece timed out"
            waiting = [p for p in read.pieces if p.start_cycle is not None and p.complete_cycle is None]
            racy = [part for part in self.racy if part.target in read.pieces]
            candidates = [p for p in waiting + [part.target for part in racy]
                          if cycle - p.start_cycle > timeout_floor(p.timeout_us)]
            if not candidates:
                ages = ", ".join(f"piece {p.index} started {cycle - p.start_cycle} cycles ago (T = {p.timeout_us} us)"
                                 for p in read.pieces if p.start_cycle is not None)
                self.fail(f"synthesized answer for {read.label()} before any piece waited more than T: {ages} "
                          "(interface specification, Completion timeout)")
            for part in racy:
                # the completion lost the race, so it met a tag in quarantine
                part.target.complete_cycle = None
                part.target.remaining = part.target.bytes
                self.racy.remove(part)
                if not getattr(part, "logged", False):
                    self.racy_required.append(part)
            unique = {id(p): p for p in candidates}
            if len(unique) == 1:
                next(iter(unique.values())).timed_out = True
            self.end_read(read, cycle)
        else:
            want = None
            why = "its data is not complete and no piece has waited T"
        if kind != want:
            want_text = ANSWER_NAMES[want] if want is not None else "no descriptor yet"
            self.fail(f"descriptor kind {ANSWER_NAMES[kind]} for {read.label()}, expected {want_text} ({why})")

        if kind == ANSWER_DATA:
            for part in [part for part in self.racy if part.target in read.pieces]:
                if getattr(part, "logged", False):
                    self.fail(f"{part.describe()} was logged as unexpected, but its read was answered with its data")
                self.racy.remove(part)
            if desc["bypass"] != int(read.ro):
                self.fail(f"descriptor bypass {desc['bypass']} for {read.label()} with Relaxed Ordering {int(read.ro)}")
            if not read.ro and desc["stamp"] != read.last_stamp:
                self.fail(f"descriptor stamp {desc['stamp']} for {read.label()}, expected {read.last_stamp} "
                          "(stamp of its last far completion)")
            if desc["poisoned"] != int(read.poisoned):
                self.fail(f"descriptor poisoned {desc['poisoned']} for {read.label()}, expected {int(read.poisoned)}")
        elif desc["bypass"] != 1:
            self.fail(f"descriptor bypass 0 for a {ANSWER_NAMES[kind]} answer of {read.label()}, "
                      "which is not ordered against posted writes")

        read.kind = kind
        read.desc_cycle = cycle
        for p in read.pieces:
            self.live.discard(p)
        env = self.env
        read.expected = answer_tlps(read, kind, env.near_id, env.near_mps, env.all_ones)
        if read.key() in self.by_key:
            self.fail(f"two reads answered under requester {read.requester_id:#06x} tag {read.tag}")
        self.by_key[read.key()] = read
        if kind in (ANSWER_UR, ANSWER_CA) and read.end_kind is None:
            self.end_read(read, cycle)
        return read

    def on_head_pop(self, read, cycle):
        if read is not None:
            read.head_pop_cycle = cycle

    # ABANDON
    def on_abandon(self, read, cycle):
        if read is None:
            self.fail("o_np_abandon while the egress has no read with pieces both issued and unissued")
            return
        if not read.ended() and not self.may_have_timed_out(read, cycle):
            self.fail(f"o_np_abandon for {read.label()}, which has not ended")
        read.abandon_cycle = cycle
        for entry in list(self.abandons):
            if entry[0] is read:
                self.abandon_latency.append(cycle - entry[2])
                self.abandons.remove(entry)
        self.stats["abandons"] += 1

    # ANSWERS
    def on_answer(self, header, beats, last_dw, payload, cycle):
        dwords = word_dwords(header)
        fmt = dwords[0] >> 29
        if fmt not in (0, 2):
            self.fail(f"answer header with Fmt {fmt}: {' '.join(f'{d:08x}' for d in dwords)}")
            return
        if dwords[3] != 0:
            self.fail(f"answer header DW 3 is {dwords[3]:08x}, expected 0 behind a 3 DW header (design notes, "
                      f"Ports of tnb_npt)")
        length = dwords[0] & 0x3FF
        has_data = fmt == 2
        dws = (length or 1024) if has_data else 0
        want_beats = (dws + BEAT_DW - 1) // BEAT_DW
        if beats != want_beats:
            self.fail(f"o_fcpl_beats {beats} for an answer of Length {length}, expected {want_beats}")
        if has_data:
            tail = dws - BEAT_DW * (want_beats - 1)
            want_mask = (1 << tail) - 1
            if last_dw != want_mask:
                self.fail(f"o_fcpl_last_dw {last_dw:#06x} for Length {length}, expected {want_mask:#06x}")
        raw = header_dwords_to_bytes(dwords[:3]) + bytes(payload[:4 * dws])
        try:
            tlp = TnbTlp.unpack(raw)
        except Exception as error:
            self.fail(f"answer header does not parse ({error}): {' '.join(f'{d:08x}' for d in dwords)}")
            return
        key = (int(tlp.requester_id), tlp.tag)
        read = self.by_key.get(key)
        if read is None:
            self.fail(f"answer {tlp.summary()} matches no read with a descriptor")
            return
        if read.head_pop_cycle is None or read.head_pop_cycle >= cycle:
            self.fail(f"answer {tlp.summary()} for {read.label()} before its descriptor left the Cpl queue")
        want = read.expected[read.answered]
        if tlp != want:
            self.fail(f"answer {read.answered + 1} of {len(read.expected)} for {read.label()} "
                      f"({ANSWER_NAMES[read.kind]}): {tlp_diff(want, tlp)} (interface specification, Answers to host X)")
        read.answered += 1
        if read.answered == len(read.expected):
            read.answer_cycle = cycle
            del self.by_key[key]
            self.env.release_key(read)
        self.stats["answer TLPs"] += 1

    # PERIODIC CHECKS
    def tick(self, cycle):
        if self.unexp and cycle - self.unexp[0].cycle > UNEXP_LIMIT:
            part = self.unexp.popleft()
            self.fail(f"no o_unexp_valid within {UNEXP_LIMIT} cycles for {part.describe()} presented at cycle "
                      f"{part.cycle}, which is unexpected (interface specification, Completions from side Y)")
        for read, deadline, end in list(self.abandons):
            if cycle > deadline:
                self.abandons.remove((read, deadline, end))
                if self.env.egress.current is read:
                    self.fail(f"no o_np_abandon within {ABANDON_LIMIT} cycles of the end of {read.label()} at cycle "
                              f"{end} while pieces were unissued")
        if cycle % 8 == 0:
            for piece in list(self.live):
                if piece.complete_cycle is not None or piece.read.ended():
                    self.live.discard(piece)
                    continue
                late = cycle - piece.start_cycle - timeout_ceiling(piece.timeout_us)
                if late > TIMEOUT_SLACK:
                    self.live.discard(piece)
                    self.fail(f"{piece.label()} of {piece.read.label()} started at cycle {piece.start_cycle} with "
                              f"T = {piece.timeout_us} us has not timed out {late} cycles after T + T/8 "
                              "(interface specification, Completion timeout)")

    # END OF TEST
    def outstanding(self):
        """Things still owed by the unit."""
        owed = []
        for read in self.reads:
            if read.answer_cycle is None:
                owed.append(f"{read.label()} not answered (descriptor {ANSWER_NAMES.get(read.kind, 'none')}, "
                            f"{read.answered} answer TLPs)")
        if self.unexp:
            owed.append(f"{len(self.unexp)} unexpected completions not logged")
        for part in self.racy_required:
            if not getattr(part, "logged", False):
                owed.append(f"{part.describe()} lost its race with the timeout and was not logged")
        return owed
