from dataclasses import dataclass, field

from cocotbext.pcie.core.tlp import CplStatus, TlpAttr, TlpType
from cocotbext.pcie.core.utils import PcieId

from .msg_model import BAR0_OFFSETS, MessageModel, MessageSide, in_message_space
from .tlp_stream import TnbTlp, apply_care

MASK32 = 0xFFFFFFFF
MASK64 = 0xFFFFFFFFFFFFFFFF

VENDOR_ID = 0xFEDC
DEVICE_ID = 0x0B01
SEG_SHIFTS = (20, 36)
BAR0_SHIFT = 14
SEGMENTS = 256
RID_ENTRIES = 32

# CONFIGURATION SPACE OFFSETS
CFG_ID = 0x00
CFG_COMMAND = 0x04
CFG_CLASS = 0x08
CFG_HEADER = 0x0C
CFG_BAR0 = 0x10
CFG_BAR1 = 0x14
CFG_BAR2 = 0x18
CFG_BAR3 = 0x1C
CFG_BAR4 = 0x20
CFG_BAR5 = 0x24
CFG_SUBSYSTEM = 0x2C
CFG_CAP_POINTER = 0x34
CFG_INTERRUPT = 0x3C
CFG_PM_CAP = 0x40
CFG_PMCSR = 0x44
CFG_MSIX_CAP = 0x50
CFG_MSIX_TABLE = 0x54
CFG_MSIX_PBA = 0x58
CFG_PCIE_CAP = 0x70
CFG_DEVICE_CAP = 0x74
CFG_DEVICE_CONTROL = 0x78
CFG_LINK_CAP = 0x7C
CFG_LINK_CONTROL = 0x80
CFG_DEVICE_CAP2 = 0x94
CFG_DEVICE_CONTROL2 = 0x98

COMMAND_MEMORY = 1 << 1
COMMAND_MASTER = 1 << 2
COMMAND_PARITY = 1 << 6
COMMAND_SERR = 1 << 8
COMMAND_INTX_DISABLE = 1 << 10
COMMAND_RW = COMMAND_MEMORY | COMMAND_MASTER | COMMAND_PARITY | COMMAND_SERR | COMMAND_INTX_DISABLE

STATUS_CAP_LIST = 1 << 20
STATUS_TARGET_ABORT = 1 << 27
STATUS_SYSTEM_ERROR = 1 << 30

DEVCTL_COR_REPORT = 1 << 0
DEVCTL_NONFATAL_REPORT = 1 << 1
DEVCTL_FATAL_REPORT = 1 << 2
DEVCTL_UR_REPORT = 1 << 3
DEVCTL_RELAXED = 1 << 4
DEVCTL_MPS_SHIFT = 5
DEVCTL_EXT_TAG = 1 << 8
DEVCTL_NO_SNOOP = 1 << 11
DEVCTL_MRRS_SHIFT = 12
DEVCTL_INITIATE_FLR = 1 << 15
DEVCTL_RW = 0x79FF
DEVCTL_RESET = DEVCTL_RELAXED | DEVCTL_NO_SNOOP | (2 << DEVCTL_MRRS_SHIFT)

DEVSTS_COR = 1 << 0
DEVSTS_NONFATAL = 1 << 1
DEVSTS_FATAL = 1 << 2
DEVSTS_UR = 1 << 3
DEVSTS_TRANSACTIONS_PENDING = 1 << 5

# BAR0 OFFSETS
REG_ID = 0x000
REG_WINDOWS = 0x004
REG_SIDE = 0x008
REG_ERR_CAUSE = 0x020
REG_ERR_HDR0 = 0x024
REG_CNT_MALFORMED = 0x040
REG_CNT_REFUSED = 0x044
REG_CNT_SEG_DROP = 0x048
REG_CNT_UNEXP_CPL = 0x04C
REG_CONT_STATUS = 0x100
REG_CONT_CTRL = 0x104
REG_CONT_CAUSE = 0x108
REG_CONT_HDR0 = 0x110
REG_CONT_DROPPED = 0x120
REG_CPL_TIMEOUT = 0x140
REG_STALL_TIMEOUT = 0x144
REG_SEG_TABLE = (0x1000, 0x1800)
REG_RID_ENTRY = 0x2000
REG_RID_CTRL = 0x2080
BAR0_ID_VALUE = 0x544E4201

ERR_VALID = 1 << 31
CONT_ARM = 1 << 0
CONT_ALL_ONES = 1 << 8
CONT_VALID = 1 << 31
CONT_HAS_HEADER = 1 << 30
CONT_FAILED_B = 1 << 8
STATUS_CONTAINED = 1 << 0
STATUS_FLUSHED = 1 << 1
STATUS_ARMED = {"A": 1 << 2, "B": 1 << 3}
STATUS_IN_RESET = {"A": 1 << 4, "B": 1 << 5}
CPL_TIMEOUT_MIN = 1
CPL_TIMEOUT_MAX = 50_000
SEG_VALID = 1 << 0
SEG_BASE_LOW = 0xFFF00000
RID_VALID = 1 << 31

# ERROR CAUSES
CAUSE_MALFORMED = 1
CAUSE_UNSUPPORTED = 2
CAUSE_NO_BAR = 3
CAUSE_MEMORY_DISABLED = 4
CAUSE_RID_MISS = 5
CAUSE_INVALID_SEGMENT = 6
CAUSE_BAR0_LENGTH = 7
CAUSE_POISONED = 8
CAUSE_UNEXPECTED_CPL = 9
CAUSE_MASTER_DISABLED = 10
CAUSE_BAD_FUNCTION = 11

# CONTAINMENT EVENTS
EVENT_LINK_DOWN = 1
EVENT_HOT_RESET = 2
EVENT_FLR = 3
EVENT_INITIATE_FLR = 4
EVENT_STALL = 5
RESET_SETTLE = 300  # cycles around a reset edge in which CONT_STATUS bits 5:4 are left open
INITIATED_RESET = 16  # cycles of the function reset that an Initiate FLR starts

MSG_ERR_COR = 0x30
MSG_ERR_NONFATAL = 0x31
MSG_ERR_FATAL = 0x33

COUNTER_MAX = MASK32

SUPPORTED_TYPES = {t.value for t in TlpType if t.value[0] != 4}
UNSUPPORTED_TYPES = {
    TlpType.IO_READ.value, TlpType.IO_WRITE.value,
    TlpType.MEM_READ_LOCKED.value, TlpType.MEM_READ_LOCKED_64.value,
    TlpType.FETCH_ADD.value, TlpType.FETCH_ADD_64.value, TlpType.SWAP.value, TlpType.SWAP_64.value,
    TlpType.CAS.value, TlpType.CAS_64.value,
    TlpType.CFG_READ_1.value, TlpType.CFG_WRITE_1.value,
}
MEMORY_READS = {TlpType.MEM_READ.value, TlpType.MEM_READ_64.value,
                TlpType.MEM_READ_LOCKED.value, TlpType.MEM_READ_LOCKED_64.value}
MEMORY_WRITES = {TlpType.MEM_WRITE.value, TlpType.MEM_WRITE_64.value}
LOCKED_READS = {TlpType.MEM_READ_LOCKED.value, TlpType.MEM_READ_LOCKED_64.value}
ATOMIC_TYPES = {TlpType.FETCH_ADD.value, TlpType.FETCH_ADD_64.value, TlpType.SWAP.value,
                TlpType.SWAP_64.value, TlpType.CAS.value, TlpType.CAS_64.value}
COMPARE_SWAPS = {TlpType.CAS.value, TlpType.CAS_64.value}
CONFIG_TYPES = {TlpType.CFG_READ_0.value, TlpType.CFG_WRITE_0.value,
                TlpType.CFG_READ_1.value, TlpType.CFG_WRITE_1.value}
BYTE_ENABLE_TYPES = MEMORY_READS | MEMORY_WRITES | CONFIG_TYPES | {TlpType.IO_READ.value, TlpType.IO_WRITE.value}
COMPLETION_TYPES = {TlpType.CPL.value, TlpType.CPL_DATA.value, TlpType.CPL_LOCKED.value, TlpType.CPL_LOCKED_DATA.value}
MESSAGE_TYPES = {t.value for t in TlpType if t.name.startswith("MSG_")}
POSTED_TYPES = MEMORY_WRITES | MESSAGE_TYPES


def byte_mask(be):
    return sum(0xFF << (8 * lane) for lane in range(4) if be >> lane & 1)


def mps_bytes(code):
    return 128 if code == 0 else 256


def read_request_bytes(code):
    return 128 if code == 0 else 256 if code == 1 else 512


def lowest_enabled(be):
    for lane in range(4):
        if be >> lane & 1:
            return lane
    return 0


def request_byte_count(length, first_be, last_be):
    if length == 1:
        if first_be == 0:
            return 1
        high = max(lane for lane in range(4) if first_be >> lane & 1)
        return high - lowest_enabled(first_be) + 1
    high = max((lane for lane in range(4) if last_be >> lane & 1), default=3)
    return length * 4 - lowest_enabled(first_be) - (3 - high)


def request_lower_address(address, first_be):
    return (address & 0x7C) + lowest_enabled(first_be)


@dataclass
class RxItem:
    """One TLP as it was put on an RX stream."""

    dwords: list  # four header DWs, DW3 as driven for a 3 DW header
    payload: bytes
    payload_beats: int
    tlp: object = None  # TnbTlp when the header parses

    @property
    def fmt(self):
        return self.dwords[0] >> 29 & 0x7

    @property
    def kind(self):
        return self.dwords[0] >> 24 & 0x1F

    @property
    def fmt_type(self):
        return (self.fmt, self.kind)

    @property
    def tc(self):
        return self.dwords[0] >> 20 & 0x7

    @property
    def attr(self):
        dword = self.dwords[0]
        return (dword >> 12 & 0x3) | (dword >> 16 & 0x4)

    @property
    def ep(self):
        return bool(self.dwords[0] >> 14 & 1)

    @property
    def at(self):
        return self.dwords[0] >> 10 & 0x3

    @property
    def length_field(self):
        return self.dwords[0] & 0x3FF

    @property
    def length(self):
        return self.length_field or 1024

    @property
    def has_data(self):
        return bool(self.fmt & 0x2)

    @property
    def requester_id(self):
        return self.dwords[1] >> 16

    @property
    def tag(self):
        dword = self.dwords[0]
        return (self.dwords[1] >> 8 & 0xFF) | (dword >> 19 & 1) << 8 | (dword >> 23 & 1) << 9

    @property
    def first_be(self):
        return self.dwords[1] & 0xF

    # completion header fields, which sit in DW1 and DW2
    @property
    def completion_requester_id(self):
        return self.dwords[2] >> 16

    @property
    def completion_tag(self):
        dword = self.dwords[0]
        return (self.dwords[2] >> 8 & 0xFF) | (dword >> 19 & 1) << 8 | (dword >> 23 & 1) << 9

    @property
    def completion_status(self):
        return self.dwords[1] >> 13 & 0x7

    @property
    def completion_byte_count(self):
        return self.dwords[1] & 0xFFF

    @property
    def completion_lower_address(self):
        return self.dwords[2] & 0x7F

    @property
    def last_be(self):
        return self.dwords[1] >> 4 & 0xF

    @property
    def address(self):
        if self.fmt & 0x1:
            return ((self.dwords[2] << 32) | self.dwords[3]) & ~0x3 & MASK64
        return self.dwords[2] & ~0x3 & MASK32

    @property
    def config_function(self):
        return self.dwords[2] >> 16 & 0x7

    @property
    def config_bus_device(self):
        return self.dwords[2] >> 24 & 0xFF, self.dwords[2] >> 19 & 0x1F

    @property
    def config_register(self):
        return self.dwords[2] & 0xFFC

    def payload_dword(self, index):
        return int.from_bytes(self.payload[4 * index:4 * index + 4], "little")


@dataclass
class Outcome:
    """What the bridge must do with one received TLP."""

    forwarded: list = field(default_factory=list)  # TLPs on TX of the partner side, in order
    completion: object = None  # local completion on TX of the receiving side
    messages: list = field(default_factory=list)  # error message codes that may appear
    cause: int = 0  # logged cause, 0 when nothing is logged
    action: str = ""
    read: object = None  # ForwardedRead whose pieces leave on TX of the partner side
    answer: list = field(default_factory=list)  # completions on TX of the partner side that end a read
    answered: object = None  # ForwardedRead that the answer belongs to
    local_answer: list = field(default_factory=list)  # synthesized answer on TX of the receiving side
    peer_writes: list = field(default_factory=list)  # PeerWrites toward the partner side, queued by the scoreboard


class HeldRequest:
    """A request taken on RX of a side after its Initiate FLR write, while that write waits for its completion."""

    def __init__(self, item, outcome, saved):
        self.item = item
        self.outcome = outcome
        self.saved = saved  # (entry, half, value, known) of segment halves before a BAR0 write of this request

    @property
    def posted(self):
        return self.item.fmt_type in POSTED_TYPES

    @property
    def taken(self):
        return getattr(self.item.tlp, "rx_cycle", None)

    @property
    def withdrawn(self):
        return getattr(self.item.tlp, "withdrawn", False)


@dataclass
class Unsettled:
    """Requests of a side not yet taken by RX when its Initiate FLR reset began, and TLPs queued after them."""

    cycle: int  # the cycle the Initiate FLR completion started on TX
    requests: list
    later: list = field(default_factory=list)


# READS THROUGH A WINDOW
PROXY_TAGS = 128
SHORT_TAGS = 32
CYCLES_PER_US = 575
TIMEOUT_SLACK = 200  # cycles allowed for building and sending a synthesized answer after its timeout


class Piece:
    """One read request that a forwarded read leaves as on TX of its destination."""

    def __init__(self, read, index, address, length, first_be, last_be):
        self.read = read
        self.index = index
        self.address = address
        self.length = length
        self.first_be = first_be
        self.last_be = last_be
        self.first_byte = address + lowest_enabled(first_be)
        self.byte_count = request_byte_count(length, first_be, last_be)
        self.tag = None
        self.requester_id = None
        self.event_held = False  # held across an event until its completion or timeout
        self.issue_cycle = None
        self.timeout = None  # T in microseconds, read when the header is taken
        self.state = "waiting"  # waiting, issued, complete, failed, orphan, quarantine, free
        self.next_byte = self.first_byte
        self.remaining = self.byte_count
        self.data = {}  # DW address -> four bytes as the far side returned them
        self.abandoned = False
        self.reissued = []  # cycles at which another piece took this tag before the answer was seen

    @property
    def end(self):
        return self.address + 4 * self.length

    def summary(self):
        tag = "-" if self.tag is None else self.tag
        return (f"piece {self.index} of read {self.read.summary()}: addr {self.address:#x} len {self.length} "
                f"be {self.first_be:x}/{self.last_be:x} tag {tag} {self.state}")


class ForwardedRead:
    """A window read from host X and what the bridge owes host X for it."""

    def __init__(self, near, far, item, translated):
        self.source = near.name
        self.destination = far.name
        self.requester_id = item.requester_id
        self.tag = item.tag
        self.tc = item.tc
        self.attr = item.attr
        self.length = item.length
        self.first_be = item.first_be
        self.last_be = item.last_be
        self.address = translated
        self.byte_count = request_byte_count(item.length, item.first_be, item.last_be)
        self.first_byte = translated + lowest_enabled(item.first_be)

        attr = item.attr & TlpAttr.IDO
        if item.attr & TlpAttr.RO and far.relaxed_enable:
            attr |= TlpAttr.RO
        if item.attr & TlpAttr.NS and far.no_snoop_enable:
            attr |= TlpAttr.NS
        self.piece_attr = attr
        self.pieces = [Piece(self, index, *part) for index, part in enumerate(
            split_read(translated, item.length, item.first_be, item.last_be, far.max_read_request))]

        self.ended = None  # data, UR, CA or timeout once the bridge has decided the answer
        self.poisoned = False
        self.timeout_window = None  # (after, by) cycles of the earliest abandoned piece
        self.after_writes = None  # posted writes toward the far side that the pieces must follow
        self.answer_started = None  # header cycle of the answer's first completion on TX X
        self.answer_done = None  # header cycle of the answer's last completion on TX X
        self.settle_by = None  # last cycle a piece may still start after a containment event
        self.built_id = None  # destination's ID before the event that reset it, on pieces built before it

    @property
    def key(self):
        return self.requester_id, self.tag

    @property
    def relaxed(self):
        return bool(self.attr & TlpAttr.RO)

    def data(self):
        merged = {}
        for piece in self.pieces:
            merged.update(piece.data)
        return merged

    def summary(self):
        return (f"{self.source}->{self.destination} rid {PcieId.from_int(self.requester_id)} tag {self.tag} "
                f"addr {self.address:#x} len {self.length} be {self.first_be:x}/{self.last_be:x}")


def split_read(address, length, first_be, last_be, size):
    """(address, length, first BE, last BE) of each piece of a read split at multiples of size."""
    end = address + 4 * length
    spans = []
    start = address
    while start < end:
        stop = min((start // size + 1) * size, end)
        spans.append((start, (stop - start) // 4))
        start = stop
    parts = []
    for index, (start, dwords) in enumerate(spans):
        first = index == 0
        last = index == len(spans) - 1
        if dwords == 1:
            parts.append((start, 1, first_be if first else last_be, 0))
        else:
            parts.append((start, dwords, first_be if first else 0xF, last_be if last else 0xF))
    return parts


class Containment:
    """The bridge-wide containment block: armed or contained, the event record and the drop count."""

    def __init__(self, model):
        self.model = model
        self.reset()

    def reset(self):
        self.contained = False
        self.armed = {"A": False, "B": False}
        self.cause = 0  # event code of the record, 0 when the record is empty
        self.failed = None
        self.header = None  # DWs of the first TLP handled at ingress, or "open" when timing decides which
        self.dropped = 0
        self.dropped_known = True
        self.dropped_possible = 0  # writes an event may or may not have dropped, beyond those the scoreboard bounds
        self.pending = False  # an event may fire that the model cannot place, so the record is left open
        self.record_open = False  # a clear of the record may or may not have been applied before a reset
        self.in_reset = {"A": False, "B": False}
        self.reset_edge = -RESET_SETTLE
        self.events = []  # (cycle, {side: code})

    # EVENTS
    def event(self, codes, uncertain):
        """codes maps each failed side to its lowest event code of the cycle."""
        for name in ("A", "B"):
            if name in codes and not self.cause:
                self.cause = codes[name]
                self.failed = name
                self.header = "open" if uncertain else None
        self.contained = True
        self.armed = {"A": False, "B": False}
        self.pending = False
        if uncertain:
            self.dropped_known = False
        self.events.append((self.model.now, dict(codes)))

    def rearm(self):
        self.contained = False
        self.armed = {"A": False, "B": False}

    def count_dropped(self, certain, possible):
        """Writes dropped from the queues at an event, and writes it may have dropped."""
        self.dropped += certain
        if possible:
            self.dropped_possible += possible
            self.dropped_known = False

    def arm(self, name):
        if self.contained:
            self.armed[name] = True

    def set_in_reset(self, name, value):
        if self.in_reset[name] != value:
            self.in_reset[name] = value
            self.reset_edge = self.model.now

    def unannounced_reset(self):
        """A function reset that no input shows (an egress stall) may have ended up to now, so the in-reset
        bits are left open for RESET_SETTLE cycles from here."""
        self.reset_edge = self.model.now

    @property
    def rearm_pending(self):
        return self.contained and all(self.armed.values())

    # INGRESS
    def ingress(self, item, posted):
        """A window TLP handled at ingress while contained."""
        if posted:
            self.dropped += 1
        if self.cause and self.header is None:
            header = list(item.dwords)
            fmt = header[0] >> 29
            if not fmt & 1:
                header[3] = 0
            self.header = header

    # REGISTERS
    def read(self, offset):
        if offset == REG_CONT_STATUS:
            value = STATUS_CONTAINED if self.contained else 0
            care = MASK32 & ~STATUS_FLUSHED  # the flush runs on the bridge's own time
            for name in ("A", "B"):
                value |= STATUS_ARMED[name] if self.armed[name] else 0
                value |= STATUS_IN_RESET[name] if self.in_reset[name] else 0
            if self.model.now - self.reset_edge < RESET_SETTLE or self.pending:
                care &= ~(STATUS_IN_RESET["A"] | STATUS_IN_RESET["B"])
            if self.rearm_pending or self.pending:
                care &= ~(STATUS_CONTAINED | STATUS_ARMED["A"] | STATUS_ARMED["B"])
            return value, care
        if offset == REG_CONT_CAUSE:
            if self.pending or self.record_open:
                return 0, 0
            if not self.cause:
                return 0, MASK32 & ~CONT_HAS_HEADER if self.contained else MASK32
            value = CONT_VALID | self.cause | (CONT_FAILED_B if self.failed == "B" else 0)
            if self.header == "open":
                return value, MASK32 & ~CONT_HAS_HEADER
            return value | (CONT_HAS_HEADER if self.header else 0), MASK32
        if REG_CONT_HDR0 <= offset < REG_CONT_HDR0 + 16:
            if self.header == "open" or (self.contained and not self.cause) or self.pending or self.record_open:
                return 0, 0
            return (self.header[(offset - REG_CONT_HDR0) // 4] if self.header else 0), MASK32
        if offset == REG_CONT_DROPPED:
            return self.dropped & MASK32, (MASK32 if self.dropped_known else 0)
        return 0, MASK32

    def write(self, offset, data):
        if offset == REG_CONT_CAUSE and data & CONT_VALID:
            self.cause = 0
            self.failed = None
            self.header = None
            self.record_open = False
        elif offset == REG_CONT_DROPPED:
            self.dropped = 0
            self.dropped_known = True
            self.dropped_possible = 0

    def settle_dropped(self, value):
        """The test has checked CONT_DROPPED against the writes it saw go missing, so the count is known again."""
        self.dropped = value
        self.dropped_known = True
        self.dropped_possible = 0


class SegmentEntry:
    def __init__(self):
        self.valid = False
        self.base_low = 0
        self.base_high = 0
        self.low_known = False  # base bits are not reset
        self.high_known = False
        self.choices = {"low": None, "high": None}  # other values a half may hold after an Initiate FLR

    @property
    def base(self):
        return (self.base_high << 32) | self.base_low

    def half(self, half):
        return (self.base_low, self.low_known) if half == "low" else (self.base_high, self.high_known)

    def set_half(self, half, value, known=True):
        if half == "low":
            self.base_low, self.low_known = value, known
        else:
            self.base_high, self.high_known = value, known
        self.choices[half] = None


class SideState:
    def __init__(self, name, seg_shifts, containment=None):
        self.name = name
        self.seg_shifts = seg_shifts
        self.segments = [[SegmentEntry() for _ in range(SEGMENTS)] for _ in seg_shifts]
        self.cont = containment
        self.reset()

    # RESET
    def reset(self):
        self.function_reset()

    def function_reset(self):
        self.bus = 0
        self.device = 0
        self.command = 0
        self.status_target_abort = False
        self.status_system_error = False
        self.bars = {0: 0, 2: 0, 4: 0}
        self.interrupt_line = 0
        self.power_state = 0
        self.msix_control = 0
        self.device_control = DEVCTL_RESET
        self.device_status = 0
        self.err_valid = False
        self.err_cause = 0
        self.err_header = [0, 0, 0, 0]
        self.counters = {REG_CNT_MALFORMED: 0, REG_CNT_REFUSED: 0, REG_CNT_SEG_DROP: 0, REG_CNT_UNEXP_CPL: 0}
        for table in self.segments:
            for entry in table:
                entry.valid = False
        self.rid_entries = [0] * RID_ENTRIES
        self.rid_enable = False
        self.message = MessageSide(self.name)  # message block, MSI-X table and PBA
        # CONT_CTRL, CPL_TIMEOUT and STALL_TIMEOUT are per side and reset with the function
        self.cpl_timeout = CPL_TIMEOUT_MAX
        self.all_ones = False
        self.stall_timeout = 0
        self.flr_requested = False  # an Initiate FLR waits for its completion to start

    # DERIVED STATE
    @property
    def pcie_id(self):
        return PcieId(self.bus, self.device, 0)

    @property
    def memory_enable(self):
        return bool(self.command & COMMAND_MEMORY)

    @property
    def master_enable(self):
        return bool(self.command & COMMAND_MASTER)

    @property
    def relaxed_enable(self):
        return bool(self.device_control & DEVCTL_RELAXED)

    @property
    def no_snoop_enable(self):
        return bool(self.device_control & DEVCTL_NO_SNOOP)

    @property
    def max_payload(self):
        return mps_bytes(self.device_control >> DEVCTL_MPS_SHIFT & 0x7)

    @property
    def max_read_request(self):
        return read_request_bytes(self.device_control >> DEVCTL_MRRS_SHIFT & 0x7)

    @property
    def extended_tags(self):
        return bool(self.device_control & DEVCTL_EXT_TAG)

    def bar_shift(self, bar):
        if bar == 0:
            return BAR0_SHIFT
        return self.seg_shifts[(bar - 2) // 2] + 8

    def bar_writable(self, bar):
        return ~((1 << self.bar_shift(bar)) - 1) & MASK64

    def bar_hit(self, bar, address):
        size = 1 << self.bar_shift(bar)
        return self.bars[bar] <= address < self.bars[bar] + size

    # CONFIGURATION SPACE
    def cfg_read(self, register):
        register &= 0xFFC
        if register in (CFG_ID, CFG_SUBSYSTEM):
            return DEVICE_ID << 16 | VENDOR_ID
        if register == CFG_COMMAND:
            value = self.command | STATUS_CAP_LIST
            value |= STATUS_TARGET_ABORT if self.status_target_abort else 0
            value |= STATUS_SYSTEM_ERROR if self.status_system_error else 0
            return value
        if register == CFG_CLASS:
            return 0x068000 << 8 | 0x01
        if register in (CFG_BAR0, CFG_BAR2, CFG_BAR4):
            bar = (register - CFG_BAR0) // 4
            prefetch = 0x8 if bar else 0x0
            return (self.bars[bar] & self.bar_writable(bar) & 0xFFFFFFF0) | prefetch | 0x4
        if register in (CFG_BAR1, CFG_BAR3, CFG_BAR5):
            bar = (register - CFG_BAR1) // 4
            return (self.bars[bar] & self.bar_writable(bar)) >> 32
        if register == CFG_CAP_POINTER:
            return CFG_PM_CAP
        if register == CFG_INTERRUPT:
            return self.interrupt_line
        if register == CFG_PM_CAP:
            return 3 << 16 | CFG_MSIX_CAP << 8 | 0x01
        if register == CFG_PMCSR:
            return self.power_state | 1 << 3
        if register == CFG_MSIX_CAP:
            return self.msix_control << 30 | 31 << 16 | CFG_PCIE_CAP << 8 | 0x11
        if register == CFG_MSIX_TABLE:
            return 0x3000
        if register == CFG_MSIX_PBA:
            return 0x3800
        if register == CFG_PCIE_CAP:
            return 2 << 16 | 0x00 << 8 | 0x10
        if register == CFG_DEVICE_CAP:
            return 1 << 28 | 1 << 5 | 0x1
        if register == CFG_DEVICE_CONTROL:
            return self.device_status << 16 | (self.device_control & DEVCTL_RW)
        if register == CFG_LINK_CAP:
            return 8 << 4 | 5
        if register == CFG_LINK_CONTROL:
            return (8 << 20 | 5 << 16)
        return 0

    def cfg_write(self, register, data, be):
        """Apply a configuration write; returns True when it asks for a function reset."""
        register &= 0xFFC
        mask = byte_mask(be)
        if register == CFG_COMMAND:
            writable = COMMAND_RW & mask
            self.command = (self.command & ~writable) | (data & writable)
            if data & mask & STATUS_TARGET_ABORT:
                self.status_target_abort = False
            if data & mask & STATUS_SYSTEM_ERROR:
                self.status_system_error = False
        elif register in (CFG_BAR0, CFG_BAR2, CFG_BAR4):
            bar = (register - CFG_BAR0) // 4
            writable = self.bar_writable(bar) & 0xFFFFFFF0 & mask
            self.bars[bar] = (self.bars[bar] & ~writable) | (data & writable)
        elif register in (CFG_BAR1, CFG_BAR3, CFG_BAR5):
            bar = (register - CFG_BAR1) // 4
            writable = self.bar_writable(bar) & (mask << 32)
            self.bars[bar] = (self.bars[bar] & ~writable) | ((data << 32) & writable)
        elif register == CFG_INTERRUPT:
            writable = 0xFF & mask
            self.interrupt_line = (self.interrupt_line & ~writable) | (data & writable)
        elif register == CFG_PMCSR:
            # a write of D1 or D2 is discarded because only D0 and D3hot exist
            if be & 1 and (data & 0x3) in (0, 3):
                self.power_state = data & 0x3
        elif register == CFG_MSIX_CAP:
            if be & 0x8:
                self.msix_control = data >> 30 & 0x3
        elif register == CFG_DEVICE_CONTROL:
            writable = DEVCTL_RW & mask
            self.device_control = (self.device_control & ~writable) | (data & writable)
            if be & 0x4:
                self.device_status &= ~(data >> 16 & 0xF)
            if be & 0x2 and data & DEVCTL_INITIATE_FLR:
                return True
        return False

    # BAR0 REGISTERS
    def bar0_read(self, offset):
        """Register value and the mask of bits that the specification pins down."""
        offset &= (1 << BAR0_SHIFT) - 4
        if in_message_space(offset):
            return self.message.read(offset), MASK32
        if self.cont is not None and REG_CONT_STATUS <= offset < REG_CONT_CTRL + 0x20 and offset != REG_CONT_CTRL:
            return self.cont.read(offset)
        if offset == REG_ID:
            return BAR0_ID_VALUE, MASK32
        if offset == REG_WINDOWS:
            return self.seg_shifts[1] << 8 | self.seg_shifts[0], MASK32
        if offset == REG_SIDE:
            return (1 if self.name == "B" else 0), MASK32
        if offset == REG_ERR_CAUSE:
            if self.err_valid:
                return ERR_VALID | self.err_cause, MASK32
            return 0, ~0xF & MASK32  # the cause field of an empty log is left open
        if REG_ERR_HDR0 <= offset < REG_ERR_HDR0 + 16:
            if self.err_valid:
                return self.err_header[(offset - REG_ERR_HDR0) // 4], MASK32
            return 0, 0
        if offset in self.counters:
            return self.counters[offset], MASK32
        for window, table in enumerate(REG_SEG_TABLE):
            if table <= offset < table + 8 * SEGMENTS:
                entry = self.segments[window][(offset - table) // 8]
                if offset & 0x4:
                    return entry.base_high, (MASK32 if entry.high_known else 0)
                value = entry.base_low | (SEG_VALID if entry.valid else 0)
                return value, (MASK32 if entry.low_known else ~SEG_BASE_LOW & MASK32)
        if REG_RID_ENTRY <= offset < REG_RID_ENTRY + 4 * RID_ENTRIES:
            return self.rid_entries[(offset - REG_RID_ENTRY) // 4], MASK32
        if offset == REG_RID_CTRL:
            return int(self.rid_enable), MASK32
        if offset == REG_CONT_CTRL:
            return (CONT_ALL_ONES if self.all_ones else 0), MASK32
        if offset == REG_CPL_TIMEOUT:
            return self.cpl_timeout, MASK32
        if offset == REG_STALL_TIMEOUT:
            return self.stall_timeout, MASK32
        return 0, MASK32

    def bar0_write(self, offset, data):
        offset &= (1 << BAR0_SHIFT) - 4
        if in_message_space(offset):
            self.message.write(offset, data)
            return
        if self.cont is not None and offset in (REG_CONT_CAUSE, REG_CONT_DROPPED):
            self.cont.write(offset, data)
            return
        if offset == REG_ERR_CAUSE:
            if data & ERR_VALID:
                self.err_valid = False
        elif offset in self.counters:
            self.counters[offset] = 0
        elif REG_RID_ENTRY <= offset < REG_RID_ENTRY + 4 * RID_ENTRIES:
            self.rid_entries[(offset - REG_RID_ENTRY) // 4] = data & (RID_VALID | 0xFFFF)
        elif offset == REG_RID_CTRL:
            self.rid_enable = bool(data & 1)
        elif offset == REG_CONT_CTRL:
            self.all_ones = bool(data & CONT_ALL_ONES)
            if data & CONT_ARM and self.cont is not None:
                self.cont.arm(self.name)
        elif offset == REG_CPL_TIMEOUT:
            self.cpl_timeout = min(max(data & 0xFFFF, CPL_TIMEOUT_MIN), CPL_TIMEOUT_MAX)
        elif offset == REG_STALL_TIMEOUT:
            self.stall_timeout = data & 0xFFFF
        else:
            for window, table in enumerate(REG_SEG_TABLE):
                if table <= offset < table + 8 * SEGMENTS:
                    entry = self.segments[window][(offset - table) // 8]
                    if offset & 0x4:
                        entry.set_half("high", data)
                    else:
                        entry.set_half("low", data & SEG_BASE_LOW)
                        entry.valid = bool(data & SEG_VALID)

    def segment_half(self, offset):
        """(entry, half) of a segment table DW at a BAR0 offset, or None."""
        offset &= (1 << BAR0_SHIFT) - 4
        for window, table in enumerate(REG_SEG_TABLE):
            if table <= offset < table + 8 * SEGMENTS:
                return self.segments[window][(offset - table) // 8], ("high" if offset & 0x4 else "low")
        return None

    def bar0_options(self, offset):
        """Other values a BAR0 read of offset may return, for a segment half an Initiate FLR left undecided."""
        found = self.segment_half(offset)
        if found is None:
            return []
        entry, half = found
        if not entry.choices[half]:
            return []
        valid = SEG_VALID if half == "low" and entry.valid else 0
        return [value | valid for value in entry.choices[half]]

    def rid_hit(self, requester_id):
        return any(entry & RID_VALID and entry & 0xFFFF == requester_id for entry in self.rid_entries)

    # ERROR LOG
    def log(self, cause, dwords, non_posted):
        """Record a logged error; returns the error message codes it may send."""
        if not self.err_valid:
            self.err_valid = True
            self.err_cause = cause
            self.err_header = list(dwords)
            fmt = dwords[0] >> 29
            if fmt != 0b100 and not fmt & 1:
                self.err_header[3] = 0

        if cause == CAUSE_MALFORMED:
            counter = REG_CNT_MALFORMED
        elif cause == CAUSE_INVALID_SEGMENT:
            counter = REG_CNT_REFUSED if non_posted else REG_CNT_SEG_DROP
        elif cause == CAUSE_UNEXPECTED_CPL:
            counter = REG_CNT_UNEXP_CPL
        else:
            counter = REG_CNT_REFUSED
        if counter is not None:
            self.counters[counter] = min(self.counters[counter] + 1, COUNTER_MAX)

        control = self.device_control
        serr = bool(self.command & COMMAND_SERR)
        messages = []
        if cause == CAUSE_MALFORMED:
            self.device_status |= DEVSTS_FATAL
            if control & DEVCTL_FATAL_REPORT or serr:
                messages.append(MSG_ERR_FATAL)
        elif cause == CAUSE_UNEXPECTED_CPL:
            self.device_status |= DEVSTS_COR
            if control & DEVCTL_COR_REPORT:
                messages.append(MSG_ERR_COR)
        else:
            self.device_status |= DEVSTS_NONFATAL
            unsupported = cause != CAUSE_BAR0_LENGTH
            if unsupported:
                self.device_status |= DEVSTS_UR
            else:
                self.status_target_abort = True
            if (control & DEVCTL_NONFATAL_REPORT or serr) and (not unsupported or control & DEVCTL_UR_REPORT):
                messages.append(MSG_ERR_NONFATAL)
        if serr and (MSG_ERR_FATAL in messages or MSG_ERR_NONFATAL in messages):
            self.status_system_error = True
        return messages


class Model:
    def __init__(self, seg_shifts=SEG_SHIFTS):
        self.seg_shifts = tuple(seg_shifts)
        self.cont = Containment(self)
        self.sides = {name: SideState(name, self.seg_shifts, self.cont) for name in ("A", "B")}
        self.memory = {"A": {}, "B": {}}  # far memory content each side's TX should leave
        self.now = 0  # clock cycle, kept by the environment
        self.timeout_slack = TIMEOUT_SLACK
        self.tags = {"A": {}, "B": {}}  # per TX side, tag -> Piece that holds it
        self.last_timeout = {"A": None, "B": None}  # T of the piece issued last for each source side
        self.ambiguous = []  # completions placed where the specification allows either outcome
        self.ids_before_event = {}  # per side failed by the latest event, its ID before the event reset it
        self.msg = MessageModel(self)
        self.held = {"A": [], "B": []}  # HeldRequests behind an Initiate FLR write that has not started its reset
        self.held_answers = {"A": [], "B": []}  # their completions, owed after the reset
        self.unsettled = {"A": None, "B": None}

    @staticmethod
    def peer(name):
        return "B" if name == "A" else "A"

    def reset(self):
        for side in self.sides.values():
            side.reset()
        self.cont.reset()
        self.tags = {"A": {}, "B": {}}
        self.last_timeout = {"A": None, "B": None}
        self.ids_before_event = {}
        self.msg.flush()
        self.held = {"A": [], "B": []}
        self.held_answers = {"A": [], "B": []}
        self.unsettled = {"A": None, "B": None}

    # RECEIVE
    def receive(self, name, item):
        """Predict the outcome of one TLP received on RX of side name."""
        unsettled = self.unsettled[name]
        if unsettled is not None:
            # decided in RX order once the requests ahead of it are settled
            unsettled.later.append(item)
            return Outcome(action="deferred")
        side = self.sides[name]
        behind = side.flr_requested and item.fmt_type not in COMPLETION_TYPES | MESSAGE_TYPES
        saved = self.segment_halves(side, item) if behind else []
        outcome = self.decide(name, item)
        if behind:
            self.note_behind(side, item, outcome, saved)
        return outcome

    def decide(self, name, item):
        side = self.sides[name]
        outcome = Outcome()

        def refuse(cause, posted_action="drop"):
            non_posted = item.fmt_type not in POSTED_TYPES
            outcome.cause = cause
            outcome.messages = side.log(cause, item.dwords, non_posted)
            if non_posted and posted_action != "silent":
                status = CplStatus.CA if cause == CAUSE_BAR0_LENGTH else CplStatus.UR
                outcome.completion = self.refusal(side, item, status)
                outcome.action = "refused"
            else:
                outcome.action = "dropped"
            return outcome

        # ROUTING ORDER
        if item.fmt == 0x4:
            return refuse(CAUSE_UNSUPPORTED, "silent")
        if item.fmt_type not in SUPPORTED_TYPES or self.malformed(side, item):
            if item.fmt_type in COMPLETION_TYPES and item.fmt_type in SUPPORTED_TYPES:
                if self.beats_only(side, item):
                    self.malformed_completion(side, item)
                else:
                    self.lost_completion(side, item)
            return refuse(CAUSE_MALFORMED, "silent")
        if item.fmt_type in UNSUPPORTED_TYPES or (item.at and item.fmt_type in MEMORY_READS | MEMORY_WRITES):
            return refuse(CAUSE_UNSUPPORTED)
        if item.fmt_type in CONFIG_TYPES:
            return self.config_request(side, item, outcome, refuse)
        if item.fmt_type in COMPLETION_TYPES:
            return self.tag_tracker(side, item, outcome, refuse)
        if item.fmt_type in MESSAGE_TYPES:
            outcome.action = "consumed"
            return outcome

        address = item.address
        if not side.memory_enable:
            return refuse(CAUSE_MEMORY_DISABLED)
        if side.bar_hit(0, address):
            return self.register_access(side, item, outcome, refuse)
        for window, bar in enumerate((2, 4)):
            if side.bar_hit(bar, address):
                return self.window_request(name, window, item, outcome, refuse)
        return refuse(CAUSE_NO_BAR)

    def beats_only(self, side, item):
        """The TLP is malformed only because its beat count disagrees with Length."""
        return not self.malformed(side, RxItem(item.dwords, item.payload, (item.length + 15) // 16 if item.has_data else 0))

    def malformed(self, side, item):
        kind = item.fmt_type
        want_beats = (item.length + 15) // 16 if item.has_data else 0
        if item.payload_beats != want_beats:
            return True
        if item.has_data and item.length * 4 > side.max_payload:
            return True
        if kind in MEMORY_READS | MEMORY_WRITES and (item.address & 0xFFF) + item.length * 4 > 0x1000:
            return True
        if kind in CONFIG_TYPES and (item.length != 1 or item.last_be != 0):
            return True
        if kind in BYTE_ENABLE_TYPES:
            if item.length > 1 and (item.first_be == 0 or item.last_be == 0):
                return True
            if item.length == 1 and item.last_be != 0:
                return True
        return False

    # LOCAL COMPLETIONS
    def completion(self, side, item, status, kind, byte_count, lower_address, data=None, care=None):
        cpl = TnbTlp()
        cpl.fmt_type = kind
        cpl.status = status
        cpl.completer_id = side.pcie_id
        cpl.requester_id = PcieId.from_int(item.requester_id)
        cpl.tag = item.tag
        cpl.tc = item.tc
        cpl.attr = TlpAttr(item.attr)
        cpl.byte_count = byte_count
        cpl.lower_address = lower_address
        if data is not None:
            cpl.data = bytearray(b"".join((value & MASK32).to_bytes(4, "little") for value in data))
            cpl.length = len(data)
            cpl.care = care
        else:
            cpl.length = 0
        return cpl

    def refusal(self, side, item, status):
        if item.fmt_type in MEMORY_READS:
            kind = TlpType.CPL_LOCKED if item.fmt_type in LOCKED_READS else TlpType.CPL
            return self.completion(side, item, status, kind,
                                   request_byte_count(item.length, item.first_be, item.last_be),
                                   request_lower_address(item.address, item.first_be))
        if item.fmt_type in ATOMIC_TYPES:
            operand = item.length * 2 if item.fmt_type in COMPARE_SWAPS else item.length * 4
            return self.completion(side, item, status, TlpType.CPL, operand, 0)
        return self.completion(side, item, status, TlpType.CPL, 4, 0)

    # CONFIGURATION REQUESTS
    def config_request(self, side, item, outcome, refuse):
        if item.config_function != 0:
            return refuse(CAUSE_BAD_FUNCTION)
        if item.ep and item.fmt_type == TlpType.CFG_WRITE_0.value:
            return refuse(CAUSE_POISONED)
        register = item.config_register
        if item.fmt_type == TlpType.CFG_WRITE_0.value:
            side.bus, side.device = item.config_bus_device
            flr = side.cfg_write(register, item.payload_dword(0), item.first_be)
            outcome.completion = self.completion(side, item, CplStatus.SC, TlpType.CPL, 4, 0)
            if flr and side.flr_requested:
                # a second Initiate FLR write is held behind the first, whose reset covers it
                flr = False
            elif flr:
                side.flr_requested = True
            # the function reset starts once this completion has started on TX
            outcome.completion.initiates_flr = side.name if flr else None
            outcome.action = "config write"
        else:
            # Transactions Pending follows pieces on the far link, whose timing the decode cannot know, so the
            # bit is left open here and checked against transactions_pending by its own tests
            care = None
            if register & 0xFFC == CFG_DEVICE_CONTROL:
                care = [MASK32 & ~(DEVSTS_TRANSACTIONS_PENDING << 16)]
            outcome.completion = self.completion(side, item, CplStatus.SC, TlpType.CPL_DATA, 4, 0,
                                                 data=[side.cfg_read(register)], care=care)
            outcome.action = "config read"
        return outcome

    # BAR0 ACCESSES
    def register_access(self, side, item, outcome, refuse):
        if item.length > 2:
            return refuse(CAUSE_BAR0_LENGTH)
        if item.ep and item.fmt_type in MEMORY_WRITES:
            return refuse(CAUSE_POISONED)
        offset = item.address - side.bars[0]
        if item.fmt_type in MEMORY_WRITES:
            peer_write = self.msg.peer_write(side, item)
            if peer_write is not None and self.cont.contained:
                self.cont.ingress(item, posted=True)
                outcome.action = "dropped, contained"
                return outcome
            if peer_write is not None:
                outcome.peer_writes = [peer_write]
                outcome.action = "peer write"
                return outcome
            for index in range(item.length):
                be = item.first_be if index == 0 else item.last_be
                if be == 0xF:
                    side.bar0_write(offset + 4 * index, item.payload_dword(index))
            self.msg.masks_written(side.name)
            outcome.action = "register write"
            return outcome
        values, cares = [], []
        for index in range(item.length):
            value, care = side.bar0_read(offset + 4 * index)
            values.append(value)
            # bits that a peer write on its way may still change are left open
            cares.append(care & ~self.msg.unsettled(side.name, (offset + 4 * index) & BAR0_OFFSETS) & MASK32)
        outcome.completion = self.completion(
            side, item, CplStatus.SC, TlpType.CPL_DATA,
            request_byte_count(item.length, item.first_be, item.last_be),
            request_lower_address(item.address, item.first_be),
            data=values, care=cares)
        self.read_options(side, offset, outcome.completion, values)
        outcome.action = "register read"
        return outcome

    def read_options(self, side, offset, completion, values):
        """Give a BAR0 read of segment halves that an Initiate FLR left undecided one completion per value mix."""
        spans = []
        for index, value in enumerate(values):
            options = side.bar0_options(offset + 4 * index)
            if options:
                entry, half = side.segment_half(offset + 4 * index)
                spans.append((index, entry, half, [value] + options))
        if not spans:
            return
        mixes = [[]]
        for span in spans:
            mixes = [mix + [(span, value)] for mix in mixes for value in span[3]]
        options = []
        for mix in mixes:
            option = TnbTlp(completion)
            data = bytearray(completion.data)
            option.settles = []
            for (index, entry, half, _), value in mix:
                data[4 * index:4 * index + 4] = value.to_bytes(4, "little")
                option.settles.append((entry, half, value & SEG_BASE_LOW if half == "low" else value))
            option.data = data
            options.append(option)
        completion.settles = options[0].settles
        completion.alternatives = options[1:]

    # WINDOWS
    def translate(self, name, window, address):
        side = self.sides[name]
        shift = self.seg_shifts[window]
        entry = side.segments[window][address >> shift & 0xFF]
        low = (1 << shift) - 1
        return (entry.base & ~low & MASK64) | (address & low), entry

    def window_request(self, name, window, item, outcome, refuse):
        side = self.sides[name]
        far = self.sides[self.peer(name)]
        translated, entry = self.translate(name, window, item.address)
        if self.cont.contained:
            # Containment comes before the window checks. Only the low address bits reach the synthesized
            # answer, and translation keeps them, so an entry never written does not matter here.
            return self.contained_ingress(side, far, item, translated, outcome)
        if not entry.valid:
            return refuse(CAUSE_INVALID_SEGMENT)
        if side.rid_enable and not side.rid_hit(item.requester_id):
            return refuse(CAUSE_RID_MISS)
        if not far.master_enable:
            return refuse(CAUSE_MASTER_DISABLED)
        if not (entry.low_known and entry.high_known):
            raise ValueError(f"side {name} window {window}: segment base was never written, translation unknown")
        if item.fmt_type in MEMORY_READS:
            outcome.read = ForwardedRead(side, far, item, translated)
            outcome.action = "read forwarded"
            return outcome

        outcome.forwarded = self.forward(far, item, translated)
        outcome.action = "forwarded"
        memory = self.memory[far.name]
        for tlp in outcome.forwarded:
            apply_write(memory, tlp)
        return outcome

    def forward(self, far, item, address):
        attr = item.attr & TlpAttr.IDO
        if item.attr & TlpAttr.RO and far.relaxed_enable:
            attr |= TlpAttr.RO
        if item.attr & TlpAttr.NS and far.no_snoop_enable:
            attr |= TlpAttr.NS

        length = item.length
        pieces = [(address, length, item.first_be, item.last_be, item.payload[:4 * length])]
        if far.max_payload == 128 and length > 32:
            rest = length - 32
            second_first = item.last_be if rest == 1 else 0xF
            second_last = 0 if rest == 1 else item.last_be
            pieces = [
                (address, 32, item.first_be, 0xF, item.payload[:128]),
                (address + 128, rest, second_first, second_last, item.payload[128:4 * length]),
            ]

        tlps = []
        for piece_address, piece_length, first_be, last_be, data in pieces:
            tlp = TnbTlp()
            tlp.fmt_type = TlpType.MEM_WRITE if piece_address < 1 << 32 else TlpType.MEM_WRITE_64
            tlp.requester_id = far.pcie_id
            tlp.tag = 0
            tlp.tc = item.tc
            tlp.ep = item.ep
            tlp.attr = TlpAttr(attr)
            tlp.address = piece_address
            tlp.length = piece_length
            tlp.first_be = first_be
            tlp.last_be = last_be
            tlp.data = bytearray(data)
            tlps.append(tlp)
        return tlps

    # CONTAINMENT
    def containment_event(self, codes, uncertain=True):
        """Events of the sides in codes in one cycle; the failed sides' functions are reset."""
        for name, code in codes.items():
            self.close_held(name, code)
        self.cont.event(codes, uncertain)
        self.cont.count_dropped(*self.msg.contain(codes))
        self.ids_before_event = {name: int(self.sides[name].pcie_id) for name in codes}
        for name in codes:
            self.sides[name].function_reset()
            if codes[name] in (EVENT_LINK_DOWN, EVENT_HOT_RESET):
                self.free_tags(name)
        # a live side that is itself still in function reset has its PBA held at reset, so nothing is raised
        live = self.peer(next(iter(codes)))
        if len(codes) == 1 and not self.cont.in_reset[live]:
            self.msg.event(live)

    # REQUESTS BEHIND AN INITIATE FLR
    def segment_halves(self, side, item):
        """Segment halves a BAR0 write may change, as they are before it."""
        if item.fmt_type not in MEMORY_WRITES or not side.memory_enable or not side.bar_hit(0, item.address):
            return []
        halves = []
        for index in range(min(item.length, 2)):
            found = side.segment_half(item.address - side.bars[0] + 4 * index)
            if found is not None:
                entry, half = found
                halves.append((entry, half, *entry.half(half)))
        return halves

    def note_behind(self, side, item, outcome, saved):
        request = HeldRequest(item, outcome, saved)
        if outcome.action == "register write":
            base = item.address - side.bars[0]
            request.offsets = [(base + 4 * index) & ((1 << BAR0_SHIFT) - 4) for index in range(item.length)]
        completion = outcome.completion
        if completion is not None:
            config = item.fmt_type in (TlpType.CFG_READ_0.value, TlpType.CFG_WRITE_0.value)
            completion.held = "config" if config else "other"
            completion.held_after = None  # last cycle of the reset, once it has begun
            if outcome.action == "config read":
                cleared = TnbTlp(completion)
                value = SideState(side.name, self.seg_shifts).cfg_read(item.config_register)
                cleared.data = bytearray(value.to_bytes(4, "little"))
                if cleared != completion:
                    completion.alternatives = [cleared]
        self.held[side.name].append(request)

    def close_held(self, name, code):
        """An event of side name: requests behind its Initiate FLR write are held through the reset it starts,
        and any other event drops them and the completions still owed for them."""
        for completion in self.held_answers[name]:
            self.release_answer(completion)
        self.held_answers[name] = []
        if self.unsettled[name] is not None:
            for request in self.unsettled[name].requests:
                self.release_answer(request.outcome.completion)
            self.unsettled[name] = None
        requests, self.held[name] = self.held[name], []
        if code != EVENT_INITIATE_FLR:
            for request in requests:
                self.release_answer(request.outcome.completion)
            return

        unsettled = []
        possible = 0
        for request in requests:
            if request.withdrawn:
                self.release_answer(request.outcome.completion)
                continue
            for op in request.outcome.peer_writes:
                # still in the receive pipeline (not counted) or queued (counted), or taken after the reset
                if op in self.msg.queued[op.destination]:
                    self.msg.queued[op.destination].remove(op)
                    op.state = "dropped"
                    possible += 1
            for offset in getattr(request, "offsets", ()):
                if offset == REG_CONT_CAUSE:
                    self.cont.record_open = True
                elif offset == REG_CONT_DROPPED:
                    self.cont.dropped_known = False
            self.hold_answer(name, request.outcome.completion, self.now)
            if request.taken is None:
                unsettled.append(request)
            else:
                self.behind_reset(request)
        self.cont.count_dropped(0, possible)
        if unsettled:
            self.unsettled[name] = Unsettled(self.now, unsettled)

    def hold_answer(self, name, completion, cycle):
        """The completion of a request behind the write whose completion started in cycle is owed after the reset."""
        if completion is None or not getattr(completion, "held", None):
            return
        completion.held_after = cycle + INITIATED_RESET
        completion.survives_event = completion.held == "config"
        self.held_answers[name].append(completion)

    @staticmethod
    def release_answer(completion):
        if completion is not None and getattr(completion, "held", None):
            completion.held = None
            completion.survives_event = False

    @staticmethod
    def behind_reset(request):
        """A BAR0 write taken before the reset is applied before it or not at all."""
        for entry, half, value, known in request.saved:
            now, now_known = entry.half(half)
            if not known or not now_known:
                entry.set_half(half, now, known=False)
            elif value != now:
                entry.choices[half] = {value}

    def settle_held(self, name, cycle):
        """RX of side name has been sampled in cycle. Once the cycle after the Initiate FLR completion has passed,
        every request behind the write is known to have been taken before the reset or not, and the TLPs left
        for after the reset are decided; returns their (item, outcome) in RX order."""
        unsettled = self.unsettled[name]
        if unsettled is None or cycle <= unsettled.cycle:
            return []
        self.unsettled[name] = None
        decided = []
        for request in unsettled.requests:
            if request.taken is not None and request.taken <= unsettled.cycle + 1:
                self.behind_reset(request)
            elif request.posted and not request.withdrawn:
                self.release_answer(request.outcome.completion)
                for entry, half, value, known in request.saved:
                    entry.set_half(half, value, known)
                decided.append((request.item, self.decide(name, request.item)))
            else:
                # a non-posted TLP on a grant from before the reset, which the controller never sends
                self.release_answer(request.outcome.completion)
        for item in unsettled.later:
            decided.append((item, self.receive(name, item)))
        return decided

    def answer_choice(self, expected, seen, cycle):
        """The option of an expected completion that seen matches (expected itself when none does), and what is
        wrong with the cycle it started in. A matched option settles the segment halves it was read from."""
        chosen = expected
        for option in [expected] + list(getattr(expected, "alternatives", ())):
            if apply_care(option, seen) == seen:
                chosen = option
                for entry, half, value in getattr(option, "settles", ()):
                    entry.set_half(half, value)
                break
        problem = None
        if getattr(expected, "held", None):
            after = expected.held_after
            if after is None or cycle <= after:
                reset = "before its reset began" if after is None else f"before its reset ended after cycle {after}"
                problem = f"completion of a request behind an Initiate FLR write, {reset}: {seen.summary()}"
        return chosen, problem

    def free_tags(self, name):
        """A link down or hot reset of side name frees every tag toward it at once, quarantined or orphaned ones too."""
        for piece in list(self.tags[name].values()):
            if piece.read.ended is not None and piece.state in ("quarantine", "dead", "orphan"):
                self.release(piece)

    def rearmed(self):
        self.cont.rearm()

    def contained_ingress(self, side, far, item, translated, outcome):
        """A window request received while contained: a write is dropped and counted, a read answered at once."""
        posted = item.fmt_type in MEMORY_WRITES
        self.cont.ingress(item, posted)
        if posted:
            outcome.action = "dropped, contained"
            return outcome
        read = ForwardedRead(side, far, item, translated)
        read.pieces = []
        read.ended = "contained"
        outcome.local_answer = self.contained_answer(read)
        outcome.answered = read
        outcome.action = "answered, contained"
        return outcome

    def contained_answer(self, read):
        """The one synthesized response to a read of the live side, as its side's CONT_CTRL.ALL_ONES selects."""
        if self.sides[read.source].all_ones:
            ones = {address: b"\xff" * 4 for address in range(read.address, read.address + 4 * read.length, 4)}
            return self.data_answer(read, ones, poisoned=False)
        return [self.status_answer(read, CplStatus.CA)]

    def contain_read(self, read, codes):
        """Tag state of a read that was outstanding at an event of the sides in codes."""
        if read.ended in (None, "data"):
            read.ended = "contained"
        if read.destination in codes and read.built_id is None:
            read.built_id = self.ids_before_event[read.destination]
        destination_code = codes.get(read.destination)
        free_now = destination_code in (EVENT_LINK_DOWN, EVENT_HOT_RESET)
        for piece in read.pieces:
            if piece.state in ("issued", "orphan", "dead"):
                piece.state = "orphan"
                piece.event_held = True
                if free_now:
                    self.release(piece)
            elif piece.state in ("complete", "failed"):
                self.release(piece)

    # TAG TRACKER
    def piece_request(self, piece, tag, built_before_event=False):
        """The memory read that a piece leaves as on TX of its destination, with the tag the bridge chose."""
        read = piece.read
        far = self.sides[read.destination]
        tlp = TnbTlp()
        tlp.fmt_type = TlpType.MEM_READ if piece.address < 1 << 32 else TlpType.MEM_READ_64
        if built_before_event and read.built_id is not None:
            tlp.requester_id = PcieId.from_int(read.built_id)
        else:
            tlp.requester_id = far.pcie_id
        tlp.tag = tag
        tlp.tc = read.tc
        tlp.attr = TlpAttr(read.piece_attr)
        tlp.address = piece.address
        tlp.length = piece.length
        tlp.first_be = piece.first_be
        tlp.last_be = piece.last_be
        return tlp

    def tag_limit(self, name):
        return PROXY_TAGS if self.sides[name].extended_tags else SHORT_TAGS

    def issue(self, piece, tag, cycle, requester_id):
        """A piece left TX of its destination under tag and requester_id; returns the tag's previous holder."""
        name = piece.read.destination
        holder = self.tags[name].get(tag)
        self.tags[name][tag] = piece
        piece.tag = tag
        piece.requester_id = int(requester_id)
        piece.issue_cycle = cycle
        piece.timeout = self.timeout_value(piece.read.source)
        piece.state = "orphan" if piece.read.ended else "issued"
        self.last_timeout[piece.read.source] = piece.timeout
        return holder

    def timeout_value(self, source):
        """T for a piece issued now: the register, unless two other values are still timing pieces."""
        wanted = self.sides[source].cpl_timeout
        in_use = {piece.timeout for table in self.tags.values() for piece in table.values()
                  if piece.read.source == source and piece.state in ("issued", "orphan", "dead")}
        if wanted not in in_use and len(in_use) >= 2:
            return self.last_timeout[source]
        return wanted

    def transactions_pending(self, name):
        """Device Status Transactions Pending of side name: a piece that its function sent has not completed or
        timed out."""
        return any(piece.state in ("issued", "orphan", "dead") for piece in self.tags[name].values())

    def quarantine_end(self, piece):
        """First cycle at which a timed-out tag may be used again."""
        return piece.issue_cycle + 2 * piece.timeout * CYCLES_PER_US + 1

    def release(self, piece):
        piece.state = "free"
        if self.tags[piece.read.destination].get(piece.tag) is piece:
            del self.tags[piece.read.destination][piece.tag]

    def tag_tracker(self, side, item, outcome, refuse):
        """A completion received on RX of side, checked against the pieces that left its TX."""
        piece = self.matched_piece(side, item)
        if piece is not None:
            verdict = self.completion_check(piece, item)
            if piece.state == "orphan" and verdict is not None:
                # its read has ended, so the completion only counts toward freeing the tag
                if verdict == "status" or self.take_part(piece, item):
                    self.release(piece)
                outcome.action = "dropped, read ended"
                return outcome
            if piece.state == "issued" and verdict == "status":
                self.end_with_error(piece, CplStatus(item.completion_status), outcome)
                return outcome
            if piece.state == "issued" and verdict == "data":
                self.accept(piece, item, outcome)
                return outcome
        return refuse(CAUSE_UNEXPECTED_CPL, "silent")

    def matched_piece(self, side, item):
        """The piece a completion names by Tag and Requester ID, or None."""
        piece = self.tags[side.name].get(item.completion_tag)
        if piece is None:
            return None
        # The ID is not checked for a piece of an ended read, because a function reset may have changed the
        # side's ID since the piece left.
        ended = piece.event_held or piece.read.ended
        if not ended and item.completion_requester_id != int(side.pcie_id):
            return None
        self.settle_timeout(piece.read)
        return piece

    def completion_check(self, piece, item):
        """status or data for a completion that passes the checks of the piece, None for an unexpected one."""
        status = item.completion_status
        if item.fmt_type == TlpType.CPL.value and status in (CplStatus.UR, CplStatus.CA):
            return "status"
        if item.fmt_type != TlpType.CPL_DATA.value or status != CplStatus.SC:
            return None
        if (item.completion_lower_address != piece.next_byte & 0x7F
                or item.completion_byte_count != piece.remaining & 0xFFF):
            return None
        if (piece.next_byte & ~0x3) + 4 * item.length > piece.end:
            return None
        return "data"

    def take_part(self, piece, item):
        """Count a checked CplD against its piece and store its DWs; returns True once the piece is complete."""
        start = piece.next_byte & ~0x3
        for index in range(item.length):
            piece.data[start + 4 * index] = bytes(item.payload[4 * index:4 * index + 4])
        stop = start + 4 * item.length
        piece.remaining -= min(stop - piece.next_byte, piece.remaining)
        piece.next_byte = stop
        return piece.remaining == 0

    def accept(self, piece, item, outcome):
        read = piece.read
        if item.ep:
            read.poisoned = True
        outcome.action = "accepted"
        if self.take_part(piece, item):
            piece.state = "complete"
            if all(other.state == "complete" for other in read.pieces):
                read.ended = "data"
                outcome.answer = self.data_answer(read, read.data())
                outcome.answered = read

    def malformed_completion(self, side, item):
        """A CplD whose header passed the checks but whose beats disagree with Length: its piece expects nothing more."""
        piece = self.matched_piece(side, item)
        if piece is None or piece.state not in ("issued", "orphan") or self.completion_check(piece, item) != "data":
            return
        piece.state = "dead"
        self.abandon(piece)

    def lost_completion(self, side, item):
        """A completion dropped before the tag tracker, malformed by its header or discarded by a function reset.
        The far side will not send it again, so the piece it names now waits for its timeout."""
        piece = self.matched_piece(side, item)
        if piece is not None and piece.state in ("issued", "orphan") and self.completion_check(piece, item) is not None:
            self.abandon(piece)

    def end_with_error(self, piece, status, outcome):
        read = piece.read
        read.ended = status.name
        piece.state = "failed"  # held until the error completion has been sent
        self.orphan_rest(read, piece)
        outcome.answer = [self.status_answer(read, status)]
        outcome.answered = read

    def orphan_rest(self, read, ended_by):
        for other in read.pieces:
            if other is ended_by:
                continue
            if other.state == "issued":
                other.state = "orphan"
            elif other.state == "complete":
                self.release(other)

    def answer_sent(self, read):
        """The last completion of the answer to read has started on TX X, so its held tags are free."""
        for piece in read.pieces:
            if piece.state in ("complete", "failed"):
                self.release(piece)

    # TIMEOUT
    def abandon(self, piece):
        """The far side sends no more completions for piece, so it will time out."""
        piece.abandoned = True
        period = piece.timeout * CYCLES_PER_US
        window = (piece.issue_cycle + period, piece.issue_cycle + period + -(-period // 8))
        read = piece.read
        if read.timeout_window is None or window[0] < read.timeout_window[0]:
            read.timeout_window = window

    def settle_timeout(self, read):
        """End read by its timeout if that is already due at the current cycle."""
        if read.ended is not None or read.timeout_window is None:
            return
        after, by = read.timeout_window
        if self.now > by:
            self.time_out(read)
        elif self.now > after:
            self.ambiguous.append(f"cycle {self.now}: completion for {read.summary()} inside its timeout window")

    def time_out(self, read):
        read.ended = "timeout"
        for piece in read.pieces:
            if piece.abandoned and piece.state in ("issued", "orphan", "dead"):
                piece.state = "quarantine"
        self.orphan_rest(read, None)

    def timeout_answer(self, read):
        """Synthesized answer to read after its timeout, as side X's CONT_CTRL.ALL_ONES selects."""
        if read.ended is None:
            self.time_out(read)
        if self.sides[read.source].all_ones:
            ones = {address: b"\xff" * 4 for address in range(read.address, read.address + 4 * read.length, 4)}
            return self.data_answer(read, ones, poisoned=False)
        return [self.status_answer(read, CplStatus.CA)]

    # ANSWERS TO HOST X
    def answer_base(self, read, kind, status):
        near = self.sides[read.source]
        cpl = TnbTlp()
        cpl.fmt_type = kind
        cpl.status = status
        cpl.completer_id = near.pcie_id
        cpl.requester_id = PcieId.from_int(read.requester_id)
        cpl.tag = read.tag
        cpl.tc = read.tc
        cpl.attr = TlpAttr(read.attr)
        return cpl

    def status_answer(self, read, status):
        cpl = self.answer_base(read, TlpType.CPL, status)
        cpl.byte_count = read.byte_count  # 4096 packs as 0, and the Tlp class reads 0 back as 4096
        cpl.lower_address = read.first_byte & 0x7F
        cpl.length = 0
        return cpl

    def data_answer(self, read, data, poisoned=None):
        """CplDs that split the read at multiples of side X's Max_Payload_Size."""
        size = self.sides[read.source].max_payload
        end_byte = read.first_byte + read.byte_count
        data_end = read.address + 4 * read.length
        answer = []
        start = read.first_byte
        while start < end_byte:
            stop = min((start // size + 1) * size, data_end)
            first_dw = start & ~0x3
            cpl = self.answer_base(read, TlpType.CPL_DATA, CplStatus.SC)
            cpl.byte_count = end_byte - start
            cpl.lower_address = start & 0x7F
            cpl.length = (stop - first_dw) // 4
            cpl.data = bytearray(b"".join(data[address] for address in range(first_dw, stop, 4)))
            cpl.ep = read.poisoned if poisoned is None else poisoned
            answer.append(cpl)
            start = stop
        return answer

    # ERROR MESSAGES
    def error_message(self, name, code):
        message = TnbTlp()
        message.fmt_type = TlpType.MSG_TO_RC
        message.requester_id = self.sides[name].pcie_id
        message.message_code = code
        message.tag = 0
        return message


def write_bytes(tlp):
    """(address, byte) pairs that a memory write TLP stores."""
    for index in range(tlp.length):
        if tlp.length == 1:
            be = tlp.first_be
        elif index == 0:
            be = tlp.first_be
        elif index == tlp.length - 1:
            be = tlp.last_be
        else:
            be = 0xF
        for lane in range(4):
            if be >> lane & 1:
                yield tlp.address + 4 * index + lane, tlp.data[4 * index + lane]


def apply_write(memory, tlp):
    for address, value in write_bytes(tlp):
        memory[address] = value

