import os
import re

from cocotbext.pcie.core.tlp import CplStatus, TlpAttr, TlpTc, TlpType
from cocotbext.pcie.core.utils import PcieId

from .tlp_stream import TnbTlp, header_dwords

CYCLES_PER_US = 575
FULL_TAGS = 128
FULL_SHORT_TAGS = 32
CPL_DEPTH = 128
BEAT_BYTES = 64
BEAT_DW = 16

# answer_e
ANSWER_DATA, ANSWER_UR, ANSWER_CA, ANSWER_SYNTH = 0, 1, 2, 3
ANSWER_NAMES = {ANSWER_DATA: "DATA", ANSWER_UR: "UR", ANSWER_CA: "CA", ANSWER_SYNTH: "SYNTH"}


def built_sizes():
    """TAGS and SHORT_TAGS that NPT_PARAMS gave the build, known before the design is loaded."""
    values = dict(re.findall(r"-G(\w+)=(\d+)", os.environ.get("NPT_PARAMS", "")))
    return int(values.get("TAGS", FULL_TAGS)), int(values.get("SHORT_TAGS", FULL_SHORT_TAGS))


def unit_sizes(dut):
    """TAGS and SHORT_TAGS of the tnb_npt under test, read from its parameters and checked against NPT_PARAMS."""
    try:
        sizes = int(dut.TAGS.value), int(dut.SHORT_TAGS.value)
    except AttributeError as error:
        raise AssertionError("the parameters TAGS and SHORT_TAGS of tnb_npt are not visible to the testbench") \
            from error
    if sizes != built_sizes():
        raise AssertionError(f"the design has TAGS and SHORT_TAGS {sizes}, NPT_PARAMS gives {built_sizes()}")
    return sizes


def piece_bytes_max(code):
    return 128 if code == 0 else 256 if code == 1 else 512


def mps_bytes(code):
    return 128 if code == 0 else 256


def timeout_floor(timeout_us):
    """Cycles a piece must stay unanswered before it may time out ("more than T")."""
    return timeout_us * CYCLES_PER_US


def timeout_ceiling(timeout_us):
    """Last cycle, counted from the start of the piece, by which it must have timed out."""
    return (timeout_us * 9 * CYCLES_PER_US) // 8


# PACKED TYPES
class Packed:
    """A packed struct of tnb_pkg, first field in the most significant bits."""

    def __init__(self, name, fields):
        self.name = name
        self.fields = fields
        self.width = sum(width for _, width in fields)

    def pack(self, **values):
        unknown = set(values) - {name for name, _ in self.fields}
        if unknown:
            raise ValueError(f"{self.name} has no field {sorted(unknown)}")
        word = 0
        for name, width in self.fields:
            value = int(values.get(name, 0))
            if value < 0 or value >= 1 << width:
                raise ValueError(f"{self.name}.{name} = {value} does not fit in {width} bits")
            word = (word << width) | value
        return word

    def unpack(self, word):
        values = {}
        for name, width in reversed(self.fields):
            values[name] = word & ((1 << width) - 1)
            word >>= width
        return values


NPT_ISSUE = Packed("npt_issue_t", [
    ("first", 1), ("last", 1), ("piece_dw", 10), ("piece_dws", 8), ("piece_la", 7), ("piece_bytes", 10),
    ("requester_id", 16), ("tag", 10), ("tc", 3), ("ido", 1), ("ro", 1), ("ns", 1), ("read_addr", 12),
    ("read_bytes", 13), ("cost", 7),
])

CPL_DESC = Packed("cpl_desc_t", [("head_tag", 7), ("kind", 2), ("poisoned", 1), ("bypass", 1), ("stamp", 7)])

CFG_STATE = Packed("cfg_state_t", [
    ("bar0_base", 50), ("bar2_base", 64), ("bar4_base", 64), ("mem_enable", 1), ("master_enable", 1),
    ("mps", 3), ("mrrs", 3), ("ext_tag", 1), ("ro_enable", 1), ("ns_enable", 1), ("id", 16),
    ("msix_enable", 1), ("msix_mask", 1),
])


def header_word(dwords):
    """tlp_hdr_t value, DW0 in the low 32 bits."""
    word = 0
    for n, dword in enumerate(list(dwords)[:4]):
        word |= (dword & 0xFFFF_FFFF) << (32 * n)
    return word


def word_dwords(word):
    return [(word >> (32 * n)) & 0xFFFF_FFFF for n in range(4)]


# BYTE ARITHMETIC
def lowest_bit(value):
    return (value & -value).bit_length() - 1


def read_byte_range(dw_address, length, first_be, last_be):
    """First byte address and byte count of a read, counted as for any read."""
    base = dw_address * 4
    if length == 1:
        if first_be == 0:
            return base, 1
        low = lowest_bit(first_be)
        high = first_be.bit_length() - 1
        return base + low, high - low + 1
    first = base + lowest_bit(first_be)
    last = base + 4 * (length - 1) + last_be.bit_length() - 1
    return first, last - first + 1


class Piece:
    def __init__(self, read, index, dw_address, dws, first, last):
        self.read = read
        self.index = index
        self.dw_address = dw_address  # DW number, address / 4
        self.dws = dws
        self.first = first
        self.last = last
        self.first_byte = max(read.first_byte, dw_address * 4)
        self.last_byte = min(read.last_byte, (dw_address + dws) * 4 - 1)
        self.bytes = self.last_byte - self.first_byte + 1

        # tag tracker view
        self.tag = None
        self.issue_cycle = None
        self.start_cycle = None
        self.timeout_us = None
        self.next_byte = self.first_byte
        self.remaining = self.bytes
        self.complete_cycle = None  # last beat of the part that brought the last byte
        self.orphan = False
        self.error_piece = False
        self.timed_out = False  # the piece whose expiry ended the read
        self.far_parts = 0  # parts the far side has planned
        self.far_presented = 0  # of them, parts presented so far
        self.far_done_cycle = None  # the last planned part has been presented
        self.racy = False

    def issue_fields(self):
        read = self.read
        return NPT_ISSUE.pack(
            first=int(self.first), last=int(self.last), piece_dw=self.dw_address & 0x3FF, piece_dws=self.dws,
            piece_la=self.first_byte & 0x7F, piece_bytes=self.bytes, requester_id=read.requester_id,
            tag=read.tag, tc=read.tc, ido=int(read.ido), ro=int(read.ro), ns=int(read.ns),
            read_addr=read.first_byte & 0xFFF, read_bytes=read.byte_count,
        )

    def label(self):
        return f"read {self.read.serial} piece {self.index} (tag {self.tag})"


class Read:
    """A memory read from the near host as the egress of the far side takes it from the NP queue."""

    def __init__(self, serial, address, length, first_be, last_be, requester_id, tag, data,
                 tc=0, ido=False, ro=False, ns=False):
        if address & 3:
            raise ValueError("read address must be DW aligned")
        if not 1 <= length <= 1024:
            raise ValueError(f"read length {length}")
        if (address & 0xFFF) + 4 * length > 4096:
            raise ValueError("read crosses a 4 KB boundary")
        self.serial = serial
        self.address = address
        self.length = length
        self.first_be = first_be
        self.last_be = last_be
        self.requester_id = requester_id
        self.tag = tag
        self.tc = tc
        self.ido = ido
        self.ro = ro
        self.ns = ns
        self.data = bytes(data)
        if len(self.data) != 4 * length:
            raise ValueError("read data must cover every DW")
        self.first_byte, self.byte_count = read_byte_range(address // 4, length, first_be, last_be)
        self.last_byte = self.first_byte + self.byte_count - 1
        self.pieces = []

        # tag tracker view
        self.end_kind = None  # UR or CA from a far completion, known at its header
        self.end_cycle = None
        self.end_piece = None
        self.kind = None  # from the descriptor
        self.desc_cycle = None
        self.head_pop_cycle = None
        self.abandon_cycle = None
        self.expected = None  # answer TLPs
        self.answered = 0  # answer TLPs seen
        self.answer_cycle = None
        self.poisoned = False
        self.last_stamp = None
        self.last_part_cycle = None
        self.issued = 0
        self.tags_held = False

    def split(self, mrrs_code):
        size = piece_bytes_max(mrrs_code) // 4
        start = self.address // 4
        end = start + self.length
        cuts = [start]
        boundary = (start // size + 1) * size
        while boundary < end:
            cuts.append(boundary)
            boundary += size
        cuts.append(end)
        count = len(cuts) - 1
        self.pieces = [Piece(self, n, cuts[n], cuts[n + 1] - cuts[n], n == 0, n == count - 1) for n in range(count)]
        return self.pieces

    def dw_bytes(self, first_dw, last_dw):
        base = self.address // 4
        return self.data[4 * (first_dw - base):4 * (last_dw - base + 1)]

    def key(self):
        return (self.requester_id, self.tag)

    def ended(self):
        return self.end_kind is not None or self.kind is not None

    def complete(self):
        return all(piece.complete_cycle is not None for piece in self.pieces)

    def label(self):
        return (f"read {self.serial} (address {self.address:#x}, {self.length} DW, BE {self.first_be:x}/{self.last_be:x}, "
                f"{self.byte_count} bytes, {len(self.pieces)} pieces, requester {self.requester_id:#06x} tag {self.tag})")


def attributes(read):
    attr = TlpAttr(0)
    if read.ns:
        attr |= TlpAttr.NS
    if read.ro:
        attr |= TlpAttr.RO
    if read.ido:
        attr |= TlpAttr.IDO
    return attr


# ANSWERS TOWARD THE NEAR HOST
def answer_tlps(read, kind, near_id, near_mps_code, all_ones):
    """The completions that answer a read, in the order they must leave."""
    def base(fmt_type, status):
        tlp = TnbTlp()
        tlp.fmt_type = fmt_type
        tlp.status = status
        tlp.completer_id = PcieId.from_int(near_id)
        tlp.requester_id = PcieId.from_int(read.requester_id)
        tlp.tag = read.tag
        tlp.tc = TlpTc(read.tc)
        tlp.attr = attributes(read)
        return tlp

    status = {ANSWER_UR: CplStatus.UR, ANSWER_CA: CplStatus.CA, ANSWER_SYNTH: CplStatus.CA}.get(kind, CplStatus.SC)
    if kind in (ANSWER_UR, ANSWER_CA) or (kind == ANSWER_SYNTH and not all_ones):
        tlp = base(TlpType.CPL, status)
        tlp.byte_count = read.byte_count
        tlp.lower_address = read.first_byte & 0x7F
        tlp.length = 0
        return [tlp]

    size = mps_bytes(near_mps_code)
    tlps = []
    start = read.first_byte
    while start <= read.last_byte:
        end = min((start // size + 1) * size - 1, read.last_byte)
        tlp = base(TlpType.CPL_DATA, CplStatus.SC)
        first_dw, last_dw = start // 4, end // 4
        tlp.length = last_dw - first_dw + 1
        tlp.byte_count = read.last_byte - start + 1
        tlp.lower_address = start & 0x7F
        if kind == ANSWER_SYNTH:
            tlp.data = bytearray(b"\xff" * (4 * tlp.length))
        else:
            tlp.data = bytearray(read.dw_bytes(first_dw, last_dw))
            tlp.ep = read.poisoned
        tlps.append(tlp)
        start = end + 1
    return tlps


# COMPLETION PARTS FROM THE FAR SIDE
class Part:
    """One completion as the receive pipeline of the far side presents it."""

    def __init__(self, tlp, piece=None, note=""):
        self.tlp = tlp
        self.piece = piece
        self.note = note
        self.dwords = header_dwords(tlp) + [0]
        self.header = header_word(self.dwords)
        self.has_data = tlp.has_data()
        payload = bytes(tlp.data) if self.has_data else b""
        self.beats = [int.from_bytes(payload[n:n + BEAT_BYTES].ljust(BEAT_BYTES, b"\0"), "little")
                      for n in range(0, len(payload), BEAT_BYTES)]
        self.abort = False  # the receive pipeline found Length and beats disagreeing
        self.ready = 0  # first cycle the part may be presented
        self.at = None  # exact cycle for the header, when a test needs one
        self.stamp = None
        self.cycle = None  # header cycle
        self.done_cycle = None  # last beat, or the header of a part without data
        self.outcome = None
        self.final = False  # last planned part of its piece

    def describe(self):
        tlp = self.tlp
        text = (f"fmt {tlp.fmt} type {tlp.type:#x} status {int(tlp.status)} tag {tlp.tag:#x} "
                f"requester {int(tlp.requester_id):#06x} bc {tlp.byte_count} la {tlp.lower_address:#x} length {tlp.length}")
        if tlp.ep:
            text += " EP"
        if self.note:
            text += f" ({self.note})"
        return text


def completion(piece, far_id, completer_id, start, end, status=CplStatus.SC, data=True, poison=False):
    """A far completion for bytes start..end of a piece (end is ignored without data)."""
    read = piece.read
    tlp = TnbTlp()
    tlp.fmt_type = TlpType.CPL_DATA if data else TlpType.CPL
    tlp.status = status
    tlp.completer_id = PcieId.from_int(completer_id)
    tlp.requester_id = PcieId.from_int(far_id)
    tlp.tag = piece.tag
    tlp.tc = TlpTc(read.tc)
    tlp.byte_count = piece.last_byte - start + 1
    tlp.lower_address = start & 0x7F
    if data:
        first_dw, last_dw = start // 4, end // 4
        tlp.length = last_dw - first_dw + 1
        tlp.data = bytearray(read.dw_bytes(first_dw, last_dw))
        tlp.ep = poison
    else:
        tlp.length = 0
    return Part(tlp, piece)


def split_points(piece, far_mps_code, rcb, rng, merge=True):
    """Byte ranges of the completions a far completer may send for a piece, cut at RCB multiples."""
    limit = mps_bytes(far_mps_code)
    ranges = []
    start = piece.first_byte
    while start <= piece.last_byte:
        # every RCB boundary after start whose completion stays within MPS
        options = []
        boundary = (start // rcb + 1) * rcb
        while boundary - 1 < piece.last_byte and (boundary - (start & ~3)) <= limit:
            options.append(boundary - 1)
            boundary += rcb
        tail_fits = (((piece.last_byte // 4) - (start // 4) + 1) * 4) <= limit
        if tail_fits:
            options.append(piece.last_byte)
        if not options:
            raise AssertionError(f"no completion split for {piece.label()} at {start:#x}")
        end = rng.choice(options) if merge else options[0]
        ranges.append((start, end))
        start = end + 1
    return ranges
