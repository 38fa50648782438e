import logging
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge
from cocotbext.pcie.core.tlp import CplStatus

from .npt_model import (
    CFG_STATE, CPL_DEPTH, CPL_DESC, NPT_ISSUE, Read, completion, split_points, unit_sizes,
)
from .npt_tracker import CheckFailure, Tracker

CLOCK_PS = 1740  # 575 MHz rounded to an even number of picoseconds
NEAR_ID = 0x1A18
FAR_ID = 0x2B88
FAR_COMPLETER_ID = 0x0300
REQUESTERS = (0x0100, 0x0208, 0x1F00)


class WatchdogExpired(AssertionError):
    pass


class Port:
    """An input that is written only when its value changes."""

    def __init__(self, handle, value=0):
        self.handle = handle
        self.value = value
        # written at once, so that the first clock edge already sees it
        handle.setimmediatevalue(value)

    def set(self, value):
        if value != self.value:
            self.handle.value = value
            self.value = value


def bit(handle):
    return int(handle.value)


# EGRESS OF THE FAR SIDE
class FarEgress:
    """Takes the ready tag for each piece of the read at the NP head, and reports each header taken by TX."""

    def __init__(self, env):
        self.env = env
        dut = env.dut
        self.issue_valid = Port(dut.i_issue_valid)
        self.issue = Port(dut.i_issue)
        self.started = Port(dut.i_np_started)
        self.started_tag = Port(dut.i_np_started_tag)
        self.reset()
        self.probability = 1.0
        self.started_delay = (1, 6)
        self.gate = None  # callable(piece, cycle): the piece may be issued in this cycle

    def reset(self):
        self.queue = deque()
        self.current = None
        self.next_piece = 0
        self.pending = None
        self.pending_tag = None
        self.starts = deque()  # [due cycle, piece], in issue order
        self.last_due = -1
        self.started_now = None
        self.issue_cycles = []

    def push(self, read):
        read.split(self.env.mrrs)
        self.queue.append(read)

    def unissued(self, read):
        return self.current is read and self.next_piece < len(read.pieces)

    def idle(self):
        return self.current is None and not self.queue and not self.starts

    def drive(self, cycle):
        env = self.env
        if self.current is None and self.queue:
            self.current = self.queue.popleft()
            self.next_piece = 0
        piece = None
        if self.current is not None:
            candidate = self.current.pieces[self.next_piece]
            if (bit(env.dut.o_tag_ready) and (self.gate is None or self.gate(candidate, cycle))
                    and env.rng.random() < self.probability):
                piece = candidate
                self.pending_tag = int(env.dut.o_tag.value)
        self.pending = piece
        if piece is not None:
            self.issue.set(piece.issue_fields())
        self.issue_valid.set(1 if piece is not None else 0)

        started = None
        if self.starts and self.starts[0][0] <= cycle:
            started = self.starts.popleft()[1]
            self.started_tag.set(started.tag)
        self.started.set(1 if started is not None else 0)
        self.started_now = started

    def sample(self, cycle, tag_ready, tag, abandon):
        env = self.env
        piece = self.pending
        if piece is not None:
            if not tag_ready or tag != self.pending_tag:
                env.tracker.fail(f"o_tag_ready/o_tag changed within the cycle of an issue "
                                 f"(tag {self.pending_tag} at mid-cycle, ready {tag_ready} tag {tag} at the edge)")
            env.tracker.on_issue(piece, tag, cycle)
            env.note(cycle, f"issue {piece.label()}{' orphan' if piece.orphan else ''}")
            self.issue_cycles.append(cycle)
            self.next_piece += 1
            low, high = self.started_delay
            due = max(cycle + env.rng.randint(low, high), self.last_due + 1)
            self.last_due = due
            self.starts.append([due, piece])
        if abandon:
            read = self.current if self.current is not None and self.next_piece > 0 else None
            env.note(cycle, f"abandon {read.label() if read else 'with no read partly issued'}")
            env.tracker.on_abandon(read, cycle)
            if read is not None:
                self.current = None
        if self.current is not None and self.next_piece == len(self.current.pieces):
            self.current = None
        if self.started_now is not None:
            env.note(cycle, f"started {self.started_now.label()}")
            env.tracker.on_started(self.started_now, cycle)
            env.far.on_started(self.started_now, cycle)


# COMPLETER OF THE FAR SIDE
class Response:
    """How the far side answers one piece."""

    def __init__(self, kind="data", latency=(8, 40), rcb=None, merge=True, poison=(), at=None, spacing=(0, 6),
                 hold=False, abort=(), count=None):
        self.kind = kind  # data, ur, ca, none, or ur_after and ca_after (the error after the first data part)
        self.latency = latency
        self.rcb = rcb
        self.merge = merge
        self.poison = poison  # part numbers sent with EP
        self.at = at  # exact header cycle of the first part
        self.spacing = spacing
        self.hold = hold  # parts wait until released
        self.abort = abort  # part numbers the receive pipeline aborts
        self.count = count  # parts sent, when fewer than the piece needs


class FarCompleter:
    """Far completer and receive pipeline: presents completion parts on i_cpl_* as S3 would."""

    def __init__(self, env):
        self.env = env
        dut = env.dut
        self.valid = Port(dut.i_cpl_valid)
        self.header = Port(dut.i_cpl_hdr)
        self.stamp_port = Port(dut.i_cpl_stamp)
        self.beat_valid = Port(dut.i_cpl_beat_valid)
        self.beat_data = Port(dut.i_cpl_beat_data)
        self.beat_last = Port(dut.i_cpl_beat_last)
        self.abort = Port(dut.i_cpl_abort)
        self.policy = lambda piece: Response()
        self.gap_probability = 0.15
        self.min_gap = 1  # idle cycles after a part with data, the header beat of the next TLP on RX
        self.rcb_choices = (64, 128)
        self.reset()

    def reset(self):
        self.jobs = []  # per piece: its parts and the cycle the next one may start
        self.current = None
        self.beat = 0
        self.abort_due = False
        self.next_header = 0
        self.stamp = 0
        self.presented = None
        self.finished = None
        self.held = []

    def idle(self):
        return not self.jobs and self.current is None and not self.held and not self.abort_due

    def on_started(self, piece, cycle):
        env = self.env
        response = self.policy(piece)
        if response.kind == "none":
            return
        rng = env.rng
        first_ready = cycle + rng.randint(*response.latency)
        parts = []
        if response.kind in ("ur", "ca"):
            status = CplStatus.UR if response.kind == "ur" else CplStatus.CA
            parts.append(completion(piece, env.far_id, FAR_COMPLETER_ID, piece.first_byte, 0, status=status,
                                    data=False))
        else:
            rcb = response.rcb or rng.choice(self.rcb_choices)
            ranges = split_points(piece, env.far_mps, rcb, rng, response.merge)
            if response.kind in ("ur_after", "ca_after"):
                if len(ranges) < 2:
                    raise CheckFailure(f"testbench: an error after data needs two parts, {piece.label()} has one")
                status = CplStatus.UR if response.kind == "ur_after" else CplStatus.CA
                parts = [completion(piece, env.far_id, FAR_COMPLETER_ID, *ranges[0]),
                         completion(piece, env.far_id, FAR_COMPLETER_ID, ranges[1][0], 0, status=status, data=False)]
            else:
                parts = [completion(piece, env.far_id, FAR_COMPLETER_ID, start, end, poison=number in response.poison)
                         for number, (start, end) in enumerate(ranges)]
        if response.count is not None:
            parts = parts[:response.count]
        for number, part in enumerate(parts):
            part.abort = number in response.abort
        parts[-1].final = True
        piece.far_parts = len(parts)
        job = {"piece": piece, "parts": deque(parts), "ready": first_ready, "spacing": response.spacing}
        if response.at is not None:
            parts[0].at = response.at
        if response.hold:
            self.held.append(job)
        else:
            self.jobs.append(job)

    def release(self, condition=lambda piece: True):
        keep = []
        for job in self.held:
            if condition(job["piece"]):
                job["ready"] = max(job["ready"], self.env.cycle + 1)
                self.jobs.append(job)
            else:
                keep.append(job)
        self.held = keep

    def inject(self, part, at=None, ready=None):
        """Present an extra completion, at an exact cycle or whenever the input is free."""
        part.at = at
        job = {"piece": None, "parts": deque([part]), "ready": ready if ready is not None else self.env.cycle,
               "spacing": (0, 0)}
        self.jobs.append(job)

    def pick(self, cycle):
        timed = [job for job in self.jobs if job["parts"][0].at is not None]
        for job in timed:
            at = job["parts"][0].at
            if at < cycle:
                raise CheckFailure(f"testbench could not present {job['parts'][0].describe()} at cycle {at}")
            if at == cycle:
                return job
        if cycle < self.next_header:
            return None
        if self.env.rng.random() < self.gap_probability:
            return None
        ready = [job for job in self.jobs if job["ready"] <= cycle and job["parts"][0].at is None]
        if not ready:
            return None
        return ready[self.env.rng.randrange(len(ready))]

    def drive(self, cycle):
        env = self.env
        self.presented = None
        self.finished = None
        valid = beat_valid = last = abort = 0
        if self.abort_due:
            abort = 1
            self.abort_due = False
            self.finished = self.current
            self.current = None
            self.next_header = cycle + 1 + self.min_gap
        elif self.current is not None:
            if env.rng.random() >= self.gap_probability:
                part = self.current
                self.beat_data.set(part.beats[self.beat])
                beat_valid = 1
                self.beat += 1
                if self.beat == len(part.beats):
                    if part.abort:
                        self.abort_due = True
                    else:
                        last = 1
                        self.finished = part
                        self.current = None
                        self.next_header = cycle + 1 + self.min_gap
        else:
            job = self.pick(cycle)
            if job is not None:
                part = job["parts"].popleft()
                if job["parts"]:
                    job["ready"] = cycle + 1 + env.rng.randint(*job["spacing"])
                else:
                    self.jobs.remove(job)
                self.stamp = (self.stamp + env.rng.randint(0, 2)) % 128
                part.stamp = self.stamp
                self.header.set(part.header)
                self.stamp_port.set(part.stamp)
                valid = 1
                self.presented = part
                if part.beats:
                    self.beat_data.set(part.beats[0])
                    beat_valid = 1
                    self.beat = 1
                    if len(part.beats) == 1:
                        if part.abort:
                            self.current = part
                            self.abort_due = True
                        else:
                            last = 1
                            self.finished = part
                            self.next_header = cycle + 1 + self.min_gap
                    else:
                        self.current = part
                else:
                    self.finished = part
                    self.next_header = cycle + 1
        self.valid.set(valid)
        self.beat_valid.set(beat_valid)
        self.beat_last.set(last)
        self.abort.set(abort)

    def sample(self, cycle):
        tracker = self.env.tracker
        if self.presented is not None:
            tracker.on_part(self.presented, cycle)
            self.env.note(cycle, f"completion {self.presented.describe()}: {self.presented.outcome}")
        if self.finished is not None:
            tracker.on_part_done(self.finished, cycle)


# CPL QUEUE OF THE ORDERING UNIT
class CplQueue:
    """Takes descriptor pushes and offers them back in order once they are eligible."""

    def __init__(self, env):
        self.env = env
        dut = env.dut
        self.head_valid = Port(dut.i_head_valid)
        self.head = Port(dut.i_head)
        self.delay = (0, 3)
        self.reset()

    def reset(self):
        self.entries = deque()  # [word, read, eligible cycle]
        self.shown = None
        self.peak = 0

    def idle(self):
        return not self.entries

    def drive(self, cycle):
        shown = None
        if self.entries and self.entries[0][2] <= cycle:
            shown = self.entries[0]
            self.head.set(shown[0])
        self.head_valid.set(1 if shown is not None else 0)
        self.shown = shown

    def sample(self, cycle, desc_valid, head_pop):
        env = self.env
        tracker = env.tracker
        if head_pop:
            if self.shown is None:
                tracker.fail("o_head_pop while i_head_valid is low")
            else:
                self.entries.popleft()
                tracker.on_head_pop(self.shown[1], cycle)
                env.note(cycle, f"head pop {CPL_DESC.unpack(self.shown[0])}")
                nxt = self.entries[0] if self.entries else None
                if nxt is not None:
                    nxt[2] = max(nxt[2], cycle + 1)
        if desc_valid:
            word = int(env.dut.o_desc.value)
            read = tracker.on_desc(word, cycle)
            env.note(cycle, f"descriptor {CPL_DESC.unpack(word)} for {read.label() if read else 'no read'}")
            eligible = cycle + 1 + env.rng.randint(*self.delay)
            self.entries.append([word, read, eligible])
            self.peak = max(self.peak, len(self.entries))
            # one descriptor per tag, so a unit built with fewer tags never fills the queue
            depth = min(CPL_DEPTH, env.tags)
            if len(self.entries) > depth:
                tracker.fail(f"{len(self.entries)} descriptors in the Cpl queue, more than the {depth} tags of the "
                             "unit")


# EGRESS OF THE NEAR SIDE
class NearEgress:
    """Pops answer headers into a two-entry stage and their payload beats as TX X takes them."""

    def __init__(self, env):
        self.env = env
        dut = env.dut
        self.pop = Port(dut.i_fcpl_pop)
        self.pld_pop = Port(dut.i_fcpl_pld_pop)
        self.started = Port(dut.i_fcpl_started)
        self.chosen = Port(dut.i_fcpl_chosen)
        self.pop_probability = 0.8
        self.tx_probability = 0.8
        self.blocked = False
        self.reset()

    def reset(self):
        self.staged = deque()
        self.ahead = deque()  # chosen, or dropped on a recall, and not yet on TX
        self.sending = None
        self.popping = False
        self.beat_popping = False
        self.started_now = False

    def idle(self):
        return not self.staged and not self.ahead and self.sending is None

    def drive(self, cycle):
        env = self.env
        dut = env.dut
        rng = env.rng
        pop = 0
        if not self.blocked and len(self.staged) < 2:
            if bit(dut.o_fcpl_valid) and rng.random() < self.pop_probability:
                pop = 1
        # TX takes a header chosen in an earlier cycle. A recalled header is dropped and its beats are
        # popped without sending, in their place in the payload FIFO.
        started = 0
        beat = 0
        if not self.blocked and rng.random() < self.tx_probability:
            if self.sending is None:
                if self.ahead:
                    self.sending = self.ahead.popleft()
                    started = 0 if self.sending.get("dropped") else 1
                    if self.sending.get("dropped") and self.sending["beats"] == 0:
                        self.sending = None
            else:
                if not bit(dut.o_fcpl_pld_valid):
                    env.tracker.fail("o_fcpl_pld_valid low while the payload of a popped answer header is owed "
                                     "(a header is shown only when all its beats are in the FIFO)")
                else:
                    beat = 1

        # The egress chooses the staged head one cycle or more ahead of TX, and never a recalled one
        chosen = 0
        if bit(dut.o_fcpl_recall):
            if not self.staged:
                env.tracker.fail("o_fcpl_recall with no header staged")
            else:
                entry = self.staged.popleft()
                entry["dropped"] = True
                self.ahead.append(entry)
        elif not self.blocked and self.staged and len([e for e in self.ahead if not e.get("dropped")]) < 2:
            if rng.random() < self.tx_probability:
                self.ahead.append(self.staged.popleft())
                chosen = 1
        self.pop.set(pop)
        self.pld_pop.set(beat)
        self.started.set(started)
        self.chosen.set(chosen)
        self.popping = pop
        self.beat_popping = beat
        self.started_now = started

    def sample(self, cycle, fcpl_valid, pld_valid):
        env = self.env
        dut = env.dut
        if self.started_now:
            if self.sending["beats"] == 0:
                self.finish(cycle)
        if self.beat_popping:
            if not pld_valid:
                env.tracker.fail("i_fcpl_pld_pop while o_fcpl_pld_valid is low at the clock edge")
            self.sending["payload"] += int(dut.o_fcpl_pld_data.value).to_bytes(64, "little")
            self.sending["taken"] += 1
            if self.sending["taken"] == self.sending["beats"]:
                self.finish(cycle)
        if self.popping:
            if not fcpl_valid:
                env.tracker.fail("i_fcpl_pop while o_fcpl_valid is low at the clock edge")
                return
            entry = {"header": int(dut.o_fcpl_hdr.value), "beats": int(dut.o_fcpl_beats.value),
                     "last_dw": int(dut.o_fcpl_last_dw.value), "payload": bytearray(), "taken": 0, "cycle": cycle}
            self.staged.append(entry)

    def finish(self, cycle):
        entry = self.sending
        self.sending = None
        if entry.get("dropped"):
            return
        self.env.tracker.on_answer(entry["header"], entry["beats"], entry["last_dw"], entry["payload"], cycle)


# ENVIRONMENT
class NptEnv:
    def __init__(self, dut, seed, watchdog, mrrs=2, near_mps=1, far_mps=1, ext_tag=True, timeout_us=7,
                 all_ones=False, near_id=NEAR_ID, far_id=FAR_ID):
        self.dut = dut
        self.tags, self.short_tags = unit_sizes(dut)
        self.seed = seed
        self.rng = random.Random(seed)
        self.log = logging.getLogger("cocotb.tb")
        self.watchdog = watchdog
        self.cycle = 0
        self.in_reset = True
        self.mrrs = mrrs
        self.near_mps = near_mps
        self.far_mps = far_mps
        self.ext_tag = ext_tag
        self.timeout_us = timeout_us
        self.all_ones = all_ones
        self.near_id = near_id
        self.far_id = far_id
        self.serial = 0
        self.keys = set()
        self.next_tag = {requester: 0 for requester in REQUESTERS}
        self.trace = None  # (first, last) cycle of an event log for debugging

        self.check_widths()
        self.rst_n = Port(dut.i_rst_n, 0)
        self.near_cfg = Port(dut.i_near_cfg, 0)
        self.far_cfg = Port(dut.i_far_cfg, 0)
        self.timeout_port = Port(dut.i_timeout_us, 0)
        self.all_ones_port = Port(dut.i_all_ones, 0)
        # containment inputs, held idle: no event and no answer-only read
        self.idle_ports = [Port(getattr(dut, name), 0) for name in (
            "i_event", "i_near_fail", "i_far_fail", "i_near_link", "i_far_link", "i_ans_valid", "i_ans_desc",
            "i_fcpl_flush")]
        self.tracker = Tracker(self)
        self.egress = FarEgress(self)
        self.far = FarCompleter(self)
        self.queue = CplQueue(self)
        self.near = NearEgress(self)
        self.drive_config()
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_PS, units="ps").start())
        cocotb.start_soon(self.run())
        self.log.info("npt environment seed %r, watchdog %d cycles, %d tags, %d with far Extended Tag off", seed,
                      watchdog, self.tags, self.short_tags)

    def note(self, cycle, text):
        if self.trace is not None and self.trace[0] <= cycle <= self.trace[1]:
            self.log.info("cycle %d: %s", cycle, text)

    def check_widths(self):
        dut = self.dut
        for name, width in (("i_issue", NPT_ISSUE.width), ("o_desc", CPL_DESC.width), ("i_head", CPL_DESC.width),
                            ("i_near_cfg", CFG_STATE.width), ("i_far_cfg", CFG_STATE.width), ("i_cpl_hdr", 128),
                            ("o_fcpl_hdr", 128), ("o_unexp_hdr", 128), ("o_tag", 7), ("i_np_started_tag", 7),
                            ("i_cpl_beat_data", 512), ("o_fcpl_pld_data", 512), ("o_fcpl_last_dw", 16),
                            ("i_timeout_us", 16), ("i_cpl_stamp", 7)):
            seen = len(getattr(dut, name))
            if seen != width:
                raise AssertionError(f"{name} is {seen} bits wide, the types of tnb_pkg give {width}")

    def drive_config(self):
        near = CFG_STATE.pack(mem_enable=1, master_enable=1, mps=self.near_mps, mrrs=2, ext_tag=1, ro_enable=1,
                              ns_enable=1, id=self.near_id)
        far = CFG_STATE.pack(mem_enable=1, master_enable=1, mps=self.far_mps, mrrs=self.mrrs,
                             ext_tag=int(self.ext_tag), ro_enable=1, ns_enable=1, id=self.far_id)
        self.near_cfg.set(near)
        self.far_cfg.set(far)
        self.timeout_port.set(self.timeout_us)
        self.all_ones_port.set(int(self.all_ones))

    def configure(self, **settings):
        for name, value in settings.items():
            if not hasattr(self, name):
                raise AttributeError(name)
            setattr(self, name, value)
        self.drive_config()

    # CYCLE LOOP
    async def run(self):
        dut = self.dut
        fall = FallingEdge(dut.i_clk)
        rise = RisingEdge(dut.i_clk)
        while True:
            await fall
            if not self.in_reset:
                cycle = self.cycle
                self.egress.drive(cycle)
                self.far.drive(cycle)
                self.queue.drive(cycle)
                self.near.drive(cycle)
            await rise
            if not self.in_reset:
                self.sample(self.cycle)
            self.cycle += 1
            if self.cycle > self.watchdog:
                owed = self.tracker.outstanding()
                raise WatchdogExpired(f"watchdog: {self.watchdog} cycles passed; {len(owed)} owed, first: {owed[:3]}")

    def sample(self, cycle):
        dut = self.dut
        tracker = self.tracker
        tag_ready = bit(dut.o_tag_ready)
        tag = int(dut.o_tag.value) if tag_ready else None
        if tag_ready:
            tracker.check_ready(tag, cycle)
        self.egress.sample(cycle, tag_ready, tag, bit(dut.o_np_abandon))
        self.far.sample(cycle)
        if bit(dut.o_unexp_valid):
            tracker.on_unexp(int(dut.o_unexp_hdr.value), cycle)
        self.queue.sample(cycle, bit(dut.o_desc_valid), bit(dut.o_head_pop))
        self.near.sample(cycle, bit(dut.o_fcpl_valid), bit(dut.o_fcpl_pld_valid))
        tracker.tick(cycle)

    async def reset(self, cycles=8):
        """Synchronous reset, with every input idle, and a fresh model."""
        self.in_reset = True
        for agent in (self.egress, self.far, self.queue, self.near):
            agent.reset()
        for port in (self.egress.issue_valid, self.egress.started, self.far.valid, self.far.beat_valid,
                     self.far.beat_last, self.far.abort, self.queue.head_valid, self.near.pop, self.near.pld_pop,
                     self.near.started):
            port.set(0)
        self.rst_n.set(0)
        self.tracker = Tracker(self)
        self.keys = set()
        await self.cycles(cycles)
        self.rst_n.set(1)
        await self.cycles(1)
        self.in_reset = False

    async def cycles(self, count):
        edge = RisingEdge(self.dut.i_clk)
        for _ in range(count):
            await edge

    async def wait_for(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await self.cycles(1)
        raise CheckFailure(f"{what} not reached within {limit} cycles")

    # READS
    def new_read(self, address, length, first_be=None, last_be=None, tc=None, ido=None, ro=None, ns=None,
                 requester=None, data=None):
        rng = self.rng
        if first_be is None:
            first_be = 0xF
        if last_be is None:
            last_be = 0 if length == 1 else 0xF
        while True:
            requester_id = requester if requester is not None else rng.choice(REQUESTERS)
            tag = self.next_tag[requester_id]
            self.next_tag[requester_id] = (tag + 1) % 1024
            if (requester_id, tag) not in self.keys:
                break
        self.keys.add((requester_id, tag))
        if data is None:
            data = rng.randbytes(4 * length)
        read = Read(self.serial, address, length, first_be, last_be, requester_id, tag, data,
                    tc=rng.randrange(8) if tc is None else tc,
                    ido=rng.random() < 0.3 if ido is None else ido,
                    ro=rng.random() < 0.3 if ro is None else ro,
                    ns=rng.random() < 0.3 if ns is None else ns)
        self.serial += 1
        self.tracker.reads.append(read)
        return read

    def release_key(self, read):
        self.keys.discard(read.key())

    def send(self, read):
        self.egress.push(read)
        return read

    def read(self, *args, **kwargs):
        return self.send(self.new_read(*args, **kwargs))

    # BACKPRESSURE
    def backpressure(self, issue=1.0, cpl_gap=0.15, near_pop=0.8, near_tx=0.8, queue_delay=(0, 3),
                     latency=None):
        self.egress.probability = issue
        self.far.gap_probability = cpl_gap
        self.near.pop_probability = near_pop
        self.near.tx_probability = near_tx
        self.queue.delay = queue_delay
        if latency is not None:
            self.far.policy = lambda piece: Response(latency=latency)

    # END OF TEST
    def quiet(self):
        return (self.egress.idle() and self.far.idle() and self.queue.idle() and self.near.idle()
                and not self.tracker.by_key and not self.tracker.unexp
                and all(read.answer_cycle is not None for read in self.tracker.reads))

    async def drain(self, limit=20_000, settle=32):
        """Wait until every read is answered, then check that nothing else comes out."""
        for _ in range(limit):
            if self.quiet():
                break
            await self.cycles(1)
        else:
            owed = self.tracker.outstanding()
            raise CheckFailure(f"not drained within {limit} cycles; {len(owed)} owed, first: {owed[:3]}")
        answers = self.tracker.stats["answer TLPs"]
        descs = sum(count for name, count in self.tracker.stats.items() if name.startswith("answers "))
        for _ in range(settle):
            await self.cycles(1)
            if bit(self.dut.o_fcpl_valid) or bit(self.dut.o_desc_valid):
                break
        if self.tracker.stats["answer TLPs"] != answers or bit(self.dut.o_fcpl_valid):
            self.tracker.fail("an answer TLP is offered after every read was answered")
        if sum(count for name, count in self.tracker.stats.items() if name.startswith("answers ")) != descs:
            self.tracker.fail("a descriptor was pushed after every read was answered")
        self.check()

    def check(self):
        tracker = self.tracker
        owed = tracker.outstanding()
        for text in owed[:5]:
            tracker.errors.append(f"at the end: {text}")
        if tracker.errors:
            raise CheckFailure(f"{len(tracker.errors)} check failures, first: {tracker.errors[0]}")

    def finish(self):
        tracker = self.tracker
        self.log.info("statistics: %s", dict(sorted(tracker.stats.items())))
        if tracker.abandon_latency:
            self.log.info("o_np_abandon latency from the end of a read: %s cycles",
                          sorted(set(tracker.abandon_latency)))
        self.check()

    async def all_tags_usable(self, limit=4000):
        """Hold one piece on every tag at once, then answer them all."""
        count = self.tracker.tag_limit()
        policy = self.far.policy
        self.far.policy = lambda piece: Response(hold=True, latency=(4, 8))
        reads = [self.read(0x40 * n, 1) for n in range(count)]
        for _ in range(limit):
            if all(read.pieces[0].start_cycle is not None for read in reads):
                break
            await self.cycles(1)
        tags = {read.pieces[0].tag for read in reads if read.pieces[0].tag is not None}
        if tags != set(range(count)):
            missing = sorted(set(range(count)) - tags)
            self.tracker.fail(f"{count} reads held at once used {len(tags)} distinct tags within {limit} cycles; "
                              f"tags never shown ready: {missing[:12]}")
        self.far.release()
        self.far.policy = policy
        await self.drain()
        self.finish()
