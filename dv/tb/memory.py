from collections import deque
from dataclasses import dataclass, field
from typing import Callable, Optional

from cocotbext.pcie.core.tlp import CplStatus, TlpType
from cocotbext.pcie.core.utils import PcieId

from .model import lowest_enabled, request_byte_count, write_bytes
from .tlp_stream import TnbTlp

COMPLETER_IDS = {"A": PcieId(0x7A, 0x00, 0), "B": PcieId(0x7B, 0x00, 0)}
SPLITS = (64, 128, 256)
QUEUE_DEPTH = 2  # RX TLPs waiting ahead of the stream before the completer adds another


@dataclass
class Answer:
    """How the far completer answers one read request. A field left at None takes the completer's setting.

    latency       cycles from the request's header on TX to its first completion being queued on RX,
                  an int or a (low, high) range drawn per request
    split         64, 128 or 256: every completion but the last ends at a multiple of this many bytes.
                  0 asks for as few completions as the far side's Max_Payload_Size allows.
    status        CplStatus.UR or CplStatus.CA ends the request with one Cpl of that status
    status_after  completions with data sent ahead of the status Cpl (0 when unset)
    poison        True poisons every completion, or a set of completion indexes to send with EP
    drop          True sends nothing, or a count of completions sent before the rest are dropped.
                  A dropped request is reported to the model, which then expects a completion timeout.
    hold_after    a count of completions sent before the request waits for release(request)
    """

    latency: object = None
    split: Optional[int] = None
    status: Optional[CplStatus] = None
    status_after: int = 0
    poison: object = None
    drop: object = None
    hold_after: Optional[int] = None


@dataclass
class FarRequest:
    """A read request served by the far completer, with the completions it plans and has sent."""

    tlp: object
    cycle: int
    due: int
    answer: Answer
    planned: list = field(default_factory=list)  # every completion built for the request
    pending: deque = field(default_factory=deque)  # completions not yet queued on RX
    sent: list = field(default_factory=list)  # (cycle, completion) as queued on RX
    dropped: list = field(default_factory=list)
    finished: Optional[int] = None  # cycle its last completion was queued
    held: bool = False

    @property
    def tag(self):
        return self.tlp.tag


class FarMemory:
    """Memory behind one side's link partner.

    It stores the memory writes that leave the side's TX and answers the memory reads that leave it,
    as the completer on the far link would: after a latency, with completions split at the read
    completion boundary, and queued on the same side's RX, where they need no grant. The data of a
    request is the memory content when its header was seen on TX, so it includes every earlier write.

    Settings that apply to every request (change them at any time, they apply to later requests):

    latency   int or (low, high) cycles, default (8, 24). The read target uses 863 (1.5 us at 575 MHz).
    split     64, 128, 256, or 0 for as few completions as Max_Payload_Size allows, default 0
    shuffle   False keeps requests answered in the order they fall due. True picks at random among the
              requests that are due, one completion at a time, so completions of different tags
              interleave. Completions of one request always stay in address order.
    answer    Answer applied to every request that has no planned override, default Answer()
    queue_depth  TLPs allowed to wait on RX before the completer queues another completion, default 2.
              Completions share RX with the host's own traffic and queue behind it.

    Per-request control:

    plan(answer, count=1)   the next count requests take this Answer instead of the settings
    policy                  a callable(request TLP) returning an Answer or None, consulted before the plan
    pause(), resume()       hold every completion on the completer until resume
    release(request)        let a request that stopped at its hold_after count go on
    inject(tlp)             queue any completion on RX at once, for example one that the bridge must reject
    completion_for(tlp)     the completions the settings would give for a request, to copy and alter

    Records: requests (every FarRequest served), outstanding (requests with completions still to
    send), peak (the largest outstanding seen).
    """

    def __init__(self, side):
        self.side = side
        self.env = side.env
        self.name = side.name
        self.data = {}
        self.writes = 0
        self.completer_id = COMPLETER_IDS[self.name]
        self.latency = (8, 24)
        self.split = 0
        self.shuffle = False
        self.answer = Answer()
        self.policy: Optional[Callable] = None
        self.plans = deque()
        self.paused = False
        self.queue_depth = QUEUE_DEPTH
        self.requests = []
        self.jobs = []
        self.peak = 0

    # MEMORY
    def write(self, tlp):
        for address, value in write_bytes(tlp):
            self.data[address] = value
        self.writes += 1

    def content(self, address):
        """A byte never written reads as a pattern of its address, so a stale or misplaced DW shows."""
        value = self.data.get(address)
        if value is not None:
            return value
        mixed = (address * 0x9E3779B1 + (0x5A if self.name == "A" else 0xA5)) & 0xFFFFFFFF
        return (mixed >> 13 ^ mixed >> 24) & 0xFF

    def read(self, address, size):
        return bytes(self.content(address + offset) for offset in range(size))

    def differences(self, expected, limit=8):
        """Addresses where this memory and the expected content disagree."""
        found = []
        for address in sorted(set(self.data) | set(expected)):
            seen = self.data.get(address)
            want = expected.get(address)
            if seen != want:
                found.append((address, want, seen))
                if len(found) >= limit:
                    break
        return found

    # CONTROL
    def plan(self, answer, count=1):
        for _ in range(count):
            self.plans.append(answer)

    def pause(self):
        self.paused = True

    def resume(self):
        self.paused = False

    def release(self, request):
        request.held = False

    def clear(self):
        """Forget every request, as after a global reset."""
        self.jobs = []
        self.plans.clear()
        self.paused = False

    @property
    def outstanding(self):
        return len(self.jobs)

    def idle(self):
        return not self.jobs

    # SERVING
    def settings_for(self, tlp):
        chosen = self.policy(tlp) if self.policy else None
        if chosen is None and self.plans:
            chosen = self.plans.popleft()
        chosen = chosen or self.answer
        base = self.answer
        return Answer(
            latency=self.latency if chosen.latency is None else chosen.latency,
            split=(base.split if base.split is not None else self.split) if chosen.split is None else chosen.split,
            status=chosen.status if chosen.status is not None else base.status,
            status_after=chosen.status_after or base.status_after,
            poison=chosen.poison if chosen.poison is not None else base.poison,
            drop=chosen.drop if chosen.drop is not None else base.drop,
            hold_after=chosen.hold_after if chosen.hold_after is not None else base.hold_after,
        )

    def serve(self, tlp, cycle):
        """A memory read left this side's TX, with its header taken in cycle."""
        answer = self.settings_for(tlp)
        latency = answer.latency
        if isinstance(latency, tuple):
            latency = self.env.rng.randint(*latency)
        request = FarRequest(tlp, cycle, cycle + latency, answer)
        request.planned = self.completion_for(tlp, answer)

        keep = len(request.planned)
        if answer.drop is True:
            keep = 0
        elif answer.drop is not None and answer.drop is not False:
            keep = min(int(answer.drop), keep)
        request.pending = deque(request.planned[:keep])
        request.dropped = request.planned[keep:]
        request.held = answer.hold_after == 0
        self.requests.append(request)
        if request.dropped:
            piece = self.env.model.tags[self.name].get(tlp.tag)
            if piece is not None and piece.state in ("issued", "orphan"):
                self.env.model.abandon(piece)
        if request.pending:
            self.jobs.append(request)
            self.peak = max(self.peak, len(self.jobs))
        return request

    def completion_for(self, tlp, answer=None):
        """Completions for a read request, split and filled in by the PCIe rules."""
        answer = answer or self.settings_for(tlp)
        mps = self.side.state.max_payload
        boundary = min(answer.split or mps, mps)
        byte_count = request_byte_count(tlp.length, tlp.first_be, tlp.last_be)
        first = tlp.address + lowest_enabled(tlp.first_be)
        end_byte = first + byte_count
        data_end = tlp.address + 4 * tlp.length
        content = self.read(tlp.address, 4 * tlp.length)

        completions = []
        start = first
        while start < end_byte:
            if answer.status is not None and len(completions) >= answer.status_after:
                break
            stop = min((start // boundary + 1) * boundary, data_end)
            first_dw = start & ~0x3
            cpl = self.completion_base(tlp, TlpType.CPL_DATA, CplStatus.SC)
            cpl.byte_count = end_byte - start
            cpl.lower_address = start & 0x7F
            cpl.length = (stop - first_dw) // 4
            cpl.data = bytearray(content[first_dw - tlp.address:stop - tlp.address])
            completions.append(cpl)
            start = stop
        if answer.status is not None:
            cpl = self.completion_base(tlp, TlpType.CPL, answer.status)
            cpl.byte_count = end_byte - start
            cpl.lower_address = start & 0x7F
            cpl.length = 0
            completions.append(cpl)

        for index, cpl in enumerate(completions):
            if answer.poison is True or (answer.poison and index in answer.poison):
                cpl.ep = True
        return completions

    def completion_base(self, tlp, kind, status):
        cpl = TnbTlp()
        cpl.fmt_type = kind
        cpl.status = status
        cpl.completer_id = self.completer_id
        cpl.requester_id = tlp.requester_id
        cpl.tag = tlp.tag
        cpl.tc = tlp.tc
        cpl.attr = tlp.attr
        return cpl

    # SENDING
    def inject(self, tlp):
        """Queue a completion on this side's RX now, ahead of anything the completer still holds."""
        self.side.host.send(tlp)

    def step(self, cycle):
        if self.paused or not self.jobs:
            return
        waiting = self.side.ctrl.rx_waiting
        while len(waiting) < self.queue_depth:
            ready = [job for job in self.jobs if job.due <= cycle and not job.held]
            if not ready:
                return
            job = self.env.rng.choice(ready) if self.shuffle else min(ready, key=lambda item: item.due)
            cpl = job.pending.popleft()
            job.sent.append((cycle, cpl))
            self.side.host.send(cpl)
            if job.answer.hold_after is not None and len(job.sent) == job.answer.hold_after:
                job.held = True
            if not job.pending:
                job.finished = cycle
                self.jobs.remove(job)
