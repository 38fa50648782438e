from itertools import count

from cocotbext.pcie.core.tlp import TlpAttr, TlpType

from .tlp_stream import TnbTlp

MASK32 = 0xFFFFFFFF
BAR0_OFFSETS = 0x3FFC  # DW offsets inside the 16 KB BAR0

# MESSAGE BLOCK OFFSETS
REG_DB_STATUS = 0x200
REG_DB_MASK = 0x204
REG_PEER_DB_SET = 0x210
REG_EVENT_VECTOR = 0x214
REG_SPAD = 0x240
REG_PEER_SPAD = 0x280
SPADS = 16
MESSAGE_BLOCK = (0x200, 0x300)

# MSI-X TABLE AND PBA
REG_MSIX_TABLE = 0x3000
REG_MSIX_PBA = 0x3800
MSIX_REGION = (0x3000, 0x4000)
MSIX_VECTORS = 32
ENTRY_BYTES = 16
ENTRY_ADDRESS_LOW, ENTRY_ADDRESS_HIGH, ENTRY_DATA, ENTRY_CONTROL = range(4)
VECTOR_MASKED = 1 << 0

# MSI-X capability control, as SideState keeps bits 31:30 of the capability DW
MSIX_ENABLE = 1 << 1
MSIX_FUNCTION_MASK = 1 << 0
CAP_ENABLE_BIT = 1 << 31
CAP_FUNCTION_MASK_BIT = 1 << 30

DB_MASK_RESET = MASK32
EVENT_VECTOR_RESET = 31

# A peer write that has become due may still be on its way to the registers for this many
# cycles, so reads of what it changes are left open until then.
SETTLE_CYCLES = 64


def in_message_space(offset):
    return MESSAGE_BLOCK[0] <= offset < MESSAGE_BLOCK[1] or MSIX_REGION[0] <= offset < MSIX_REGION[1]


def is_peer_register(offset):
    return offset == REG_PEER_DB_SET or REG_PEER_SPAD <= offset < REG_PEER_SPAD + 4 * SPADS


def entry_offset(vector, dword=0):
    return REG_MSIX_TABLE + ENTRY_BYTES * vector + 4 * dword


def bits_of(mask):
    return [bit for bit in range(32) if mask >> bit & 1]


class MessageSide:
    """Message block, MSI-X table and PBA of one side, as a function reset leaves them."""

    def __init__(self, name):
        self.name = name
        self.db_status = 0
        self.db_mask = DB_MASK_RESET
        self.event_vector = EVENT_VECTOR_RESET
        self.spads = [0] * SPADS
        self.table = [[0, 0, 0, VECTOR_MASKED] for _ in range(MSIX_VECTORS)]
        self.pba = 0
        self.racing = 0  # vectors masked while their write waited at the egress, sent or in the PBA

    def address(self, vector):
        entry = self.table[vector]
        return entry[ENTRY_ADDRESS_HIGH] << 32 | entry[ENTRY_ADDRESS_LOW]

    def read(self, offset):
        if offset == REG_DB_STATUS:
            return self.db_status
        if offset == REG_DB_MASK:
            return self.db_mask
        if offset == REG_EVENT_VECTOR:
            return self.event_vector
        if REG_SPAD <= offset < REG_SPAD + 4 * SPADS:
            return self.spads[(offset - REG_SPAD) // 4]
        if REG_MSIX_TABLE <= offset < REG_MSIX_TABLE + ENTRY_BYTES * MSIX_VECTORS:
            vector, dword = divmod((offset - REG_MSIX_TABLE) // 4, 4)
            return self.table[vector][dword]
        if offset == REG_MSIX_PBA:
            return self.pba
        return 0

    def write(self, offset, data):
        if offset == REG_DB_STATUS:
            self.db_status &= ~data & MASK32
        elif offset == REG_DB_MASK:
            self.db_mask = data & MASK32
        elif offset == REG_EVENT_VECTOR:
            self.event_vector = data & 0x1F
        elif REG_SPAD <= offset < REG_SPAD + 4 * SPADS:
            self.spads[(offset - REG_SPAD) // 4] = data & MASK32
        elif REG_MSIX_TABLE <= offset < REG_MSIX_TABLE + ENTRY_BYTES * MSIX_VECTORS:
            vector, dword = divmod((offset - REG_MSIX_TABLE) // 4, 4)
            if dword == ENTRY_ADDRESS_LOW:
                self.table[vector][dword] = data & ~0x3 & MASK32
            elif dword == ENTRY_CONTROL:
                self.table[vector][dword] = data & VECTOR_MASKED
            else:
                self.table[vector][dword] = data & MASK32


class PeerWrite:
    """A write of PEER_DB_SET or PEER_SPADn from host X, on its way to side Y."""

    def __init__(self, source, destination, writes, dwords, cycle):
        self.source = source
        self.destination = destination
        self.writes = writes  # (offset, data) of the peer DWs with all byte enables set
        self.dwords = dwords
        self.received = cycle
        self.after_writes = None  # posted writes toward Y that must start on TX Y first
        self.state = "queued"  # queued, applied or dropped
        self.applied = None
        self.raised = []  # MsixWrites that applying it owed

    def touched(self):
        """(offset, mask) of side Y's registers that applying this write may change."""
        found = []
        for offset, data in self.writes:
            if offset == REG_PEER_DB_SET:
                found += [(REG_DB_STATUS, data), (REG_MSIX_PBA, data)]
            else:
                found.append((REG_SPAD + offset - REG_PEER_SPAD, MASK32))
        return found

    def summary(self):
        text = " ".join(f"{offset:#x}={data:#010x}" for offset, data in self.writes) or "no DW"
        return f"peer write {self.source}->{self.destination} {text}"


class MsixWrite:
    """An MSI-X write that must appear on TX of side."""

    def __init__(self, side, vector, tlp, after_writes, group, optional=False):
        self.side = side  # the MessageSide that raised it
        self.vector = vector
        self.tlp = tlp
        self.after_writes = after_writes
        self.group = group
        self.optional = optional
        self.deadline = None  # last cycle it may start, once its side has failed
        self.racing = False  # masked while waiting, so it is sent now or from the PBA once unmasked

    def summary(self):
        return f"MSI-X vector {self.vector} to {self.tlp.address:#x} data {self.tlp.data.hex()}"


class MessageModel:
    """Doorbells, scratchpads and MSI-X of both sides, with the peer writes between them."""

    def __init__(self, model):
        self.model = model
        self.groups = count()
        self.listeners = []  # called with (name, MsixWrite, cycle) for every MSI-X write seen
        self.may_start = lambda name, cycle, deadline: cycle <= deadline  # the scoreboard's rule after an event
        self.flush()

    def flush(self):
        self.queued = {"A": [], "B": []}  # per destination, peer writes not yet applied, in order
        self.recent = {"A": [], "B": []}  # per destination, peer writes applied lately
        self.expected = {"A": [], "B": []}  # per TX side, MSI-X writes owed
        self.addresses = {"A": set(), "B": set()}  # every address an MSI-X write of the side was owed to
        self.doubtful = {"A": [], "B": []}  # per destination, peer writes an event may have dropped after all

    def side(self, name):
        return self.model.sides[name].message

    @property
    def now(self):
        return self.model.now

    # PEER WRITES
    def peer_write(self, side, item):
        """The PeerWrite that a BAR0 write covering a peer register becomes, or None for any other write."""
        offsets = [(item.address - side.bars[0] + 4 * index) & BAR0_OFFSETS for index in range(item.length)]
        if not any(is_peer_register(offset) for offset in offsets):
            return None
        writes = []
        for index, offset in enumerate(offsets):
            be = item.first_be if index == 0 else item.last_be
            if be == 0xF and is_peer_register(offset):
                writes.append((offset, item.payload_dword(index)))
        return PeerWrite(side.name, self.model.peer(side.name), writes, list(item.dwords), self.now)

    def unsettled(self, name, offset):
        """Bits of side name's register at offset that a peer write still on its way may change."""
        self.recent[name] = [op for op in self.recent[name] if op.applied > self.now - SETTLE_CYCLES]
        bits = self.side(name).racing if offset == REG_MSIX_PBA else 0
        for op in self.queued[name] + self.recent[name] + self.doubtful[name]:
            for register, mask in op.touched():
                if register == offset:
                    bits |= mask
        return bits

    def settled(self):
        """No peer write is queued or was applied too recently to have reached the registers."""
        for name in ("A", "B"):
            if self.queued[name]:
                return False
            if any(op.applied > self.now - SETTLE_CYCLES for op in self.recent[name]):
                return False
        return True

    def queue(self, op, after_writes, seen):
        """A peer write took its place behind after_writes posted writes toward its destination."""
        op.after_writes = after_writes
        self.queued[op.destination].append(op)
        self.apply_due(op.destination, seen)

    def apply_due(self, name, seen):
        """Apply the peer writes toward side name whose earlier posted writes have all started."""
        queue = self.queued[name]
        while queue and queue[0].after_writes <= seen:
            self.apply(queue.pop(0))

    def apply(self, op):
        state = self.side(op.destination)
        op.state = "applied"
        op.applied = self.now
        self.recent[op.destination].append(op)
        for offset, data in op.writes:
            if offset == REG_PEER_DB_SET:
                rising = data & ~state.db_status & MASK32
                state.db_status |= data
                op.raised += self.raise_vectors(op.destination, bits_of(rising & ~state.db_mask), op.after_writes)
            else:
                state.spads[(offset - REG_PEER_SPAD) // 4] = data

    # CONTAINMENT
    def contain(self, failed):
        """An event of the sides in failed; returns the peer writes it dropped and those it may have dropped."""
        dropped = 0
        for name in ("A", "B"):
            for op in self.queued[name]:
                op.state = "dropped"
            dropped += len(self.queued[name])
            self.queued[name] = []

        # A peer write applied fewer than SETTLE_CYCLES ago may still have been in the receive pipeline,
        # where the event drops it, so its count, its registers and its MSI-X writes are left open.
        possible = 0
        for name in ("A", "B"):
            for op in self.recent[name]:
                if op.applied > self.now - SETTLE_CYCLES and op not in self.doubtful[name]:
                    possible += 1
                    self.doubtful[name].append(op)
                    for msix in op.raised:
                        msix.optional = True
        for name in failed:
            self.doubtful[name] = []  # its registers are reset with its function
        return dropped, possible

    def event(self, live):
        """An event with side live left running raises that side's EVENT_VECTOR."""
        self.raise_vectors(live, [self.side(live).event_vector], 0)

    def cut(self, name, deadline):
        """Side name failed: MSI-X writes owed on its TX may still start up to deadline, and need not."""
        for msix in self.expected[name]:
            msix.optional = True
            msix.deadline = deadline if msix.deadline is None else min(msix.deadline, deadline)

    # MSI-X
    def may_send(self, name, vector):
        control = self.model.sides[name].msix_control
        return (bool(control & MSIX_ENABLE) and not control & MSIX_FUNCTION_MASK
                and not self.side(name).table[vector][ENTRY_CONTROL] & VECTOR_MASKED)

    def raise_vectors(self, name, vectors, after_writes):
        """Raise vectors on side name; returns the MSI-X writes this owes."""
        state = self.side(name)
        group = next(self.groups)
        owed = []
        for vector in sorted(vectors):
            if state.racing >> vector & 1:
                # covered if the write still waits in the PBA, and sent again if it had gone
                owed.append(self.send(name, vector, after_writes, group, optional=True))
                continue
            if self.waiting(name, vector):
                # the write owed may already have been built, so one more is allowed
                owed.append(self.send(name, vector, after_writes, group, optional=True))
            elif state.pba >> vector & 1:
                continue
            elif self.may_send(name, vector):
                owed.append(self.send(name, vector, after_writes, group))
            else:
                state.pba |= 1 << vector
        return owed

    def waiting(self, name, vector):
        state = self.side(name)
        return any(msix.vector == vector and msix.side is state and not msix.optional for msix in self.expected[name])

    def masks_written(self, name):
        """A vector whose write waits at the egress when its mask is set may have been taken already."""
        state = self.side(name)
        for msix in self.expected[name]:
            if msix.side is state and not msix.optional and not self.may_send(name, msix.vector):
                msix.optional = True
                msix.racing = True
                state.racing |= 1 << msix.vector

    def release_pending(self, name):
        """Send every PBA vector of side name that may now be sent, lowest first."""
        state = self.side(name)
        for vector in bits_of(state.racing):
            if self.may_send(name, vector):
                # sent before the mask or held in the PBA, the write is owed exactly once
                state.racing &= ~(1 << vector)
                for msix in self.expected[name]:
                    if msix.racing and msix.vector == vector and msix.side is state:
                        msix.optional = False
                        msix.racing = False
        group = next(self.groups)
        for vector in bits_of(state.pba):
            if self.may_send(name, vector):
                state.pba &= ~(1 << vector)
                self.send(name, vector, 0, group)

    def send(self, name, vector, after_writes, group, optional=False):
        state = self.side(name)
        self.addresses[name].add(state.address(vector))
        msix = MsixWrite(state, vector, self.msix_tlp(name, vector), after_writes, group, optional)
        self.expected[name].append(msix)
        return msix

    def msix_tlp(self, name, vector):
        state = self.side(name)
        address = state.address(vector)
        tlp = TnbTlp()
        tlp.fmt_type = TlpType.MEM_WRITE if address < 1 << 32 else TlpType.MEM_WRITE_64
        tlp.requester_id = self.model.sides[name].pcie_id
        tlp.tag = 0
        tlp.tc = 0
        tlp.attr = TlpAttr(0)
        tlp.address = address
        tlp.length = 1
        tlp.first_be = 0xF
        tlp.last_be = 0
        tlp.data = bytearray(state.table[vector][ENTRY_DATA].to_bytes(4, "little"))
        return tlp

    def is_msix(self, name, tlp):
        return tlp.length == 1 and tlp.address in self.addresses[name]

    def observe(self, name, tlp, seen, cycle):
        """An MSI-X write on TX name; returns the problems found."""
        owed = self.expected[name]
        matches = [n for n, msix in enumerate(owed) if msix.tlp == tlp]
        if not matches:
            return [f"TX {name} cycle {cycle}: MSI-X write that no raised vector predicts: {tlp.summary()}"]
        index = next((n for n in matches if not owed[n].optional),
                     next((n for n in matches if owed[n].racing), matches[0]))
        msix = owed.pop(index)
        if msix.racing:
            msix.side.racing &= ~(1 << msix.vector)
        problems = []
        if msix.deadline is not None and not self.may_start(name, cycle, msix.deadline):
            problems.append(f"TX {name} cycle {cycle}: {msix.summary()} toward the failed side after the event, "
                            f"and not as a TLP that may follow on TX {name} after cycle {msix.deadline}")
        earlier = [other for other in owed[:index] if other.group == msix.group and not other.optional]
        if earlier and not msix.optional:
            problems.append(f"TX {name} cycle {cycle}: {msix.summary()} before {earlier[0].summary()} "
                            f"raised with it, lowest vector first")
        if seen < msix.after_writes:
            problems.append(f"TX {name} cycle {cycle}: {msix.summary()} passed a posted write received before its "
                            f"doorbell ({seen} of {msix.after_writes} earlier writes seen)")
        for listener in self.listeners:
            listener(name, msix, cycle)
        return problems

    def outstanding(self):
        missing = []
        for name in ("A", "B"):
            current = self.side(name)
            owed = [msix for msix in self.expected[name] if not msix.optional and msix.side is current]
            if owed:
                missing.append(f"TX {name}: {len(owed)} MSI-X write(s), next {owed[0].summary()}")
            if self.queued[name]:
                missing.append(f"side {name}: {len(self.queued[name])} peer write(s) not applied, next "
                               f"{self.queued[name][0].summary()}")
        return missing
