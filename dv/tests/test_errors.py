import itertools
import struct
from dataclasses import dataclass
from typing import Callable, Optional

import cocotb
from cocotbext.pcie.core.tlp import CplStatus, Tlp, TlpAt, TlpAttr, TlpType
from cocotbext.pcie.core.utils import PcieId

from tb.env import Env, LAYOUTS
from tb.model import (
    CFG_COMMAND, CFG_DEVICE_CONTROL, CFG_INTERRUPT, COMMAND_MASTER, COMMAND_MEMORY, COMMAND_SERR,
    DEVCTL_COR_REPORT, DEVCTL_FATAL_REPORT, DEVCTL_MPS_SHIFT, DEVCTL_NONFATAL_REPORT, DEVCTL_UR_REPORT,
    DEVSTS_COR, DEVSTS_FATAL, DEVSTS_NONFATAL, DEVSTS_UR, ERR_VALID, REG_CNT_MALFORMED, REG_CNT_REFUSED,
    REG_CNT_SEG_DROP, REG_CNT_UNEXP_CPL, REG_ERR_CAUSE, REG_ERR_HDR0, REG_RID_CTRL, REG_SEG_TABLE, SEG_SHIFTS,
    SEG_VALID, STATUS_SYSTEM_ERROR, STATUS_TARGET_ABORT,
)
from tb.tlp_stream import TnbTlp, header_dwords

# PROGRAMMED STATE
SEGMENT = {0: 1, 1: 2}  # the one valid segment of each window
SEGMENT_BASE = {0: 0x0000_0000_4560_0000, 1: 0x0000_0012_0000_0000}
UNPROGRAMMED = {0: 9, 1: 9}
NO_BAR_32 = 0xC000_0000  # outside every BAR of both sides
NO_BAR_64 = 0x5000_0000_0000

# ERROR CAUSES AND REPORTING
MALFORMED, UNSUPPORTED, NO_BAR, MEMORY_OFF, RID_MISS, INVALID_SEGMENT = 1, 2, 3, 4, 5, 6
BAR0_LENGTH, POISONED, UNEXPECTED_CPL, MASTER_OFF, BAD_FUNCTION = 7, 8, 9, 10, 11
ERR_COR, ERR_NONFATAL, ERR_FATAL = 0x30, 0x31, 0x33
COUNTERS = (REG_CNT_MALFORMED, REG_CNT_REFUSED, REG_CNT_SEG_DROP, REG_CNT_UNEXP_CPL)
REPORT_BITS = DEVCTL_COR_REPORT | DEVCTL_NONFATAL_REPORT | DEVCTL_FATAL_REPORT | DEVCTL_UR_REPORT
MEMORY_READS = {TlpType.MEM_READ, TlpType.MEM_READ_64, TlpType.MEM_READ_LOCKED, TlpType.MEM_READ_LOCKED_64}
LOCKED_READS = {TlpType.MEM_READ_LOCKED, TlpType.MEM_READ_LOCKED_64}
ATOMICS = {TlpType.FETCH_ADD, TlpType.FETCH_ADD_64, TlpType.SWAP, TlpType.SWAP_64, TlpType.CAS, TlpType.CAS_64}


@dataclass(frozen=True)
class Reporting:
    cor: bool = False
    nonfatal: bool = False
    fatal: bool = False
    ur: bool = False
    serr: bool = False

    @classmethod
    def from_bits(cls, bits):
        return cls(*(bool(bits >> n & 1) for n in range(5)))

    def control(self):
        return ((DEVCTL_COR_REPORT if self.cor else 0) | (DEVCTL_NONFATAL_REPORT if self.nonfatal else 0)
                | (DEVCTL_FATAL_REPORT if self.fatal else 0) | (DEVCTL_UR_REPORT if self.ur else 0))


ALL_ENABLED = Reporting(True, True, True, True, True)
ALL_CLEAR = Reporting()


def expected_counter(cause, posted):
    if cause == MALFORMED:
        return REG_CNT_MALFORMED
    if cause == UNEXPECTED_CPL:
        return REG_CNT_UNEXP_CPL
    if cause == INVALID_SEGMENT:
        return REG_CNT_SEG_DROP if posted else REG_CNT_REFUSED
    return REG_CNT_REFUSED if cause else None


def expected_device_status(cause):
    if cause == 0:
        return 0
    if cause == MALFORMED:
        return DEVSTS_FATAL
    if cause == UNEXPECTED_CPL:
        return DEVSTS_COR
    if cause == BAR0_LENGTH:
        return DEVSTS_NONFATAL
    return DEVSTS_NONFATAL | DEVSTS_UR


def expected_messages(cause, reporting):
    if cause == 0:
        return []
    if cause == MALFORMED:
        return [ERR_FATAL] if reporting.fatal or reporting.serr else []
    if cause == UNEXPECTED_CPL:
        return [ERR_COR] if reporting.cor else []
    severity_on = reporting.nonfatal or reporting.serr
    if severity_on and (cause == BAR0_LENGTH or reporting.ur):
        return [ERR_NONFATAL]
    return []


# REQUESTS
def side_id(side):
    layout = LAYOUTS[side.name]
    return PcieId(layout.bus, layout.device, 0)


def window_address(side, window, offset, segment=None):
    index = SEGMENT[window] if segment is None else segment
    return side.host.bars[2 + 2 * window] + (index << SEG_SHIFTS[window]) + offset


def memory_kind(address, write):
    if write:
        return TlpType.MEM_WRITE if address < 1 << 32 else TlpType.MEM_WRITE_64
    return TlpType.MEM_READ if address < 1 << 32 else TlpType.MEM_READ_64


def make_request(side, kind, address, length=1, first_be=0xF, last_be=0x0, data=None, tag=None, tc=0,
                 attr=0, requester_id=None, at=TlpAt.DEFAULT, ep=False):
    tlp = TnbTlp()
    tlp.fmt_type = kind
    tlp.requester_id = side.host.requester_id if requester_id is None else requester_id
    tlp.tag = side.host.allocate_tag(tlp.requester_id) if tag is None else tag
    tlp.address = address
    tlp.length = length
    tlp.first_be = first_be
    tlp.last_be = last_be
    tlp.tc = tc
    tlp.attr = TlpAttr(attr)
    tlp.at = at
    tlp.ep = ep
    if data is not None:
        tlp.data = bytearray(data)
    return tlp


def config_request(side, kind, register, length=1, first_be=0xF, last_be=0x0, data=None, function=0,
                   target=None, ep=False):
    tlp = side.host.config_tlp(kind, register, function, first_be, target)
    tlp.length = length
    tlp.last_be = last_be
    tlp.ep = ep
    if data is not None:
        tlp.data = bytearray(data)
    return tlp


def fill(env, dwords):
    return bytes(env.rng.getrandbits(8) for _ in range(4 * dwords))


def lowest_enabled(be):
    return next((lane for lane in range(4) if be >> lane & 1), 0)


def expected_refusal(request, completer, status):
    """Completion that the specification's table gives for a refused request."""
    cpl = Tlp.create_completion_for_tlp(request, completer, False, status)
    cpl.length = 0
    if request.fmt_type in LOCKED_READS:
        cpl.fmt_type = TlpType.CPL_LOCKED
    if request.fmt_type in MEMORY_READS:
        cpl.byte_count = request.get_be_byte_count()
        cpl.lower_address = (request.address & 0x7C) + lowest_enabled(request.first_be)
    elif request.fmt_type in ATOMICS:
        # the operand size, which for CAS is half the payload
        cpl.byte_count = request.length * (2 if request.fmt_type in (TlpType.CAS, TlpType.CAS_64) else 4)
        cpl.lower_address = 0
    else:
        cpl.byte_count = 4
        cpl.lower_address = 0
    return cpl


COMPLETION_FIELDS = ("fmt", "type", "status", "completer_id", "requester_id", "tag", "tc", "attr", "bcm",
                     "byte_count", "lower_address", "length", "ep", "td", "at")


def completion_differences(expected, seen):
    found = [f"{name}: expected {getattr(expected, name)!s} seen {getattr(seen, name)!s}"
             for name in COMPLETION_FIELDS if getattr(expected, name) != getattr(seen, name)]
    if bytes(seen.data) != bytes(expected.data):
        found.append(f"{len(seen.data)} bytes of data, expected {len(expected.data)} bytes"
                     + (" with other content" if len(seen.data) == len(expected.data) else ""))
    return found


def expected_read_answer(side, request, window):
    """One CplD for a forwarded read that no boundary of side X's Max_Payload_Size cuts, from the far memory."""
    cpl = Tlp.create_completion_for_tlp(request, side_id(side), True, CplStatus.SC)
    cpl.byte_count = request.get_be_byte_count()
    cpl.lower_address = (request.address & 0x7C) + lowest_enabled(request.first_be)
    cpl.length = request.length
    offset = (request.address - side.host.bars[2 + 2 * window]) & ((1 << SEG_SHIFTS[window]) - 1)
    translated = (SEGMENT_BASE[window] ^ side_mask(side)) + offset
    cpl.data = bytearray(side.peer.mem.read(translated, 4 * request.length))
    return cpl


# STIMULUS
@dataclass
class Stimulus:
    tlp: Optional[Tlp] = None  # sent through the Tlp class
    dwords: Optional[list] = None  # raw header DWs as driven on the header beat
    payload: bytes = b""
    payload_beats: Optional[int] = None
    non_posted: bool = False
    request_key: Optional[tuple] = None  # (Requester ID, tag) of a read hidden behind a prefix

    def key(self):
        """(Requester ID, tag) that a completion for this request would carry, or None."""
        if self.request_key is not None:
            return self.request_key
        if not self.non_posted:
            return None
        header = self.header()
        return header[1] >> 16, (header[1] >> 8 & 0xFF) | (header[0] >> 19 & 1) << 8 | (header[0] >> 23 & 1) << 9

    def header(self):
        """ERR_HDR0 to ERR_HDR3 for this TLP: DW3 reads 0 behind a 3 DW header."""
        words = header_dwords(self.tlp) if self.tlp is not None else list(self.dwords[:4])
        words = words + [0] * (4 - len(words))
        fmt = words[0] >> 29
        if fmt != 0b100 and not fmt & 1:
            words[3] = 0
        return words


def raw_header(tlp, fmt=None, kind=None, length=None):
    """Header DWs of a Tlp with Fmt, Type or Length overwritten."""
    words = header_dwords(tlp)
    if fmt is not None:
        words[0] = (words[0] & ~(0x7 << 29)) | fmt << 29
    if kind is not None:
        words[0] = (words[0] & ~(0x1F << 24)) | kind << 24
    if length is not None:
        words[0] = (words[0] & ~0x3FF) | (length & 0x3FF)
    return words


@dataclass
class Case:
    name: str
    cause: int
    posted: bool
    make: Callable
    answer: Optional[CplStatus] = None  # completion status, None when nothing is returned
    setup: Optional[Callable] = None
    cleanup: Optional[Callable] = None
    verify: Optional[Callable] = None
    forwarded: int = 0  # TLPs the bad request itself leaves on the far TX
    read_window: Optional[int] = None  # a read forwarded through this window and answered with data


# SETUP ACTIONS
async def set_command(side, clear=0, add=0):
    await side.host.cfg_write(CFG_COMMAND, (side.state.command & ~clear) | add, be=0x3)


async def set_max_payload(side, code):
    control = side.state.device_control & ~(0x7 << DEVCTL_MPS_SHIFT)
    await side.host.cfg_write(CFG_DEVICE_CONTROL, control | code << DEVCTL_MPS_SHIFT, be=0x3)


def with_max_payload(code):
    async def setup(env, side):
        await set_max_payload(side, code)
    return setup


async def restore_max_payload(env, side):
    await set_max_payload(side, 1)


async def memory_off(env, side):
    await set_command(side, clear=COMMAND_MEMORY)


async def memory_on(env, side):
    await set_command(side, add=COMMAND_MEMORY)


async def far_master_off(env, side):
    await set_command(side.peer, clear=COMMAND_MASTER)


async def far_master_on(env, side):
    await set_command(side.peer, add=COMMAND_MASTER)


async def rid_table_on(env, side):
    await env.program_rid(side, 0, side.host.requester_id)
    await env.rid_enable(side, True)


async def rid_table_off(env, side):
    await env.rid_enable(side, False)
    await env.program_rid(side, 0, 0, valid=False)


# VERIFY ACTIONS
async def segment_unchanged(env, side):
    for window in (0, 1):
        offset = REG_SEG_TABLE[window] + 8 * SEGMENT[window]
        low, high = await side.host.bar0_read(offset, 2)
        base = SEGMENT_BASE[window] ^ side_mask(side)
        assert low == (base & 0xFFF0_0000) | SEG_VALID, f"side {side.name} window {window} entry low {low:#x}"
        assert high == base >> 32, f"side {side.name} window {window} entry high {high:#x}"
    follower, = await side.host.bar0_read(REG_SEG_TABLE[0] + 8 * (SEGMENT[0] + 1))
    assert not follower & SEG_VALID, f"side {side.name}: the entry after segment {SEGMENT[0]} became valid"


async def rid_control_clear(env, side):
    value, = await side.host.bar0_read(REG_RID_CTRL)
    assert value == 0, f"side {side.name}: RID_CTRL {value:#x} after a write that must be dropped"


async def interrupt_line_unchanged(env, side):
    value = await side.host.cfg_read(CFG_INTERRUPT)
    want = env.interrupt_lines[side.name]
    assert value == want, f"side {side.name}: Interrupt Line register {value}, was {want} before the request"


def side_mask(side):
    return 0x10_0000_0000 if side.name == "B" else 0


# CASES
def malformed_cases():
    cases = []
    window_write = lambda env, side, offset, dwords, **extra: Stimulus(tlp=make_request(
        side, TlpType.MEM_WRITE, window_address(side, 0, offset), dwords, 0xF, 0xF if dwords > 1 else 0,
        fill(env, dwords), **extra))

    def bar0_read(offset, length, first_be=0xF, last_be=0xF):
        return lambda env, side: Stimulus(tlp=make_request(
            side, memory_kind(side.host.bars[0], False), side.host.bars[0] + offset, length, first_be, last_be),
            non_posted=True)

    def write_with_beats(dwords, beats):
        def make(env, side):
            tlp = window_write(env, side, 0x800, dwords).tlp
            return Stimulus(dwords=header_dwords(tlp), payload=bytes(tlp.data), payload_beats=beats)
        return make

    def config_write_with_beats(beats):
        def make(env, side):
            tlp = config_request(side, TlpType.CFG_WRITE_0, CFG_INTERRUPT, data=b"\x5a\x00\x00\x00")
            return Stimulus(dwords=header_dwords(tlp), payload=bytes(tlp.data), payload_beats=beats,
                            non_posted=True)
        return make

    def bar0_read_with_beats(beats):
        def make(env, side):
            tlp = bar0_read(0x000, 1, 0xF, 0)(env, side).tlp
            return Stimulus(dwords=header_dwords(tlp), payload=b"", payload_beats=beats, non_posted=True)
        return make

    def reserved(fmt, kind, data_dwords):
        def make(env, side):
            base = make_request(side, TlpType.MEM_WRITE if data_dwords else TlpType.MEM_READ,
                                window_address(side, 0, 0x900), max(data_dwords, 1), 0xF, 0)
            words = raw_header(base, fmt=fmt, kind=kind)
            if fmt & 1 and len(words) == 3:
                words.append(0x0000_0900)
            return Stimulus(dwords=words, payload=fill(env, data_dwords))
        return make

    # payload size
    cases.append(Case("write of 33 DW at Max_Payload_Size 128", MALFORMED, True,
                      lambda env, side: window_write(env, side, 0x100, 33),
                      setup=with_max_payload(0), cleanup=restore_max_payload))
    cases.append(Case("write of 65 DW at Max_Payload_Size 256", MALFORMED, True,
                      lambda env, side: window_write(env, side, 0x100, 65)))
    cases.append(Case("write of 65 DW at Max_Payload_Size code 512", MALFORMED, True,
                      lambda env, side: window_write(env, side, 0x100, 65),
                      setup=with_max_payload(2), cleanup=restore_max_payload))

    # 4 KB boundary
    cases.append(Case("write crossing 4 KB", MALFORMED, True,
                      lambda env, side: window_write(env, side, 0x3FC0, 32)))
    cases.append(Case("BAR0 read crossing 4 KB", MALFORMED, False, bar0_read(0xFFC, 2)))
    cases.append(Case("window read crossing 4 KB", MALFORMED, False, lambda env, side: Stimulus(
        tlp=make_request(side, TlpType.MEM_READ_64, window_address(side, 1, 0x7F40), 64, 0xF, 0xF),
        non_posted=True)))

    # Length against beats
    cases.append(Case("write Length 32 ending after one payload beat", MALFORMED, True, write_with_beats(32, 1)))
    cases.append(Case("write Length 64 ending after two payload beats", MALFORMED, True, write_with_beats(64, 2)))
    cases.append(Case("write Length 4 ending on its header beat", MALFORMED, True, write_with_beats(4, 0)))
    cases.append(Case("write Length 16 running three payload beats", MALFORMED, True, write_with_beats(16, 3)))
    cases.append(Case("write Length 40 running four payload beats", MALFORMED, True, write_with_beats(40, 4)))
    cases.append(Case("read followed by a payload beat", MALFORMED, False, bar0_read_with_beats(1)))
    cases.append(Case("config write ending on its header beat", MALFORMED, False, config_write_with_beats(0),
                      verify=interrupt_line_unchanged))
    cases.append(Case("config write running two payload beats", MALFORMED, False, config_write_with_beats(2),
                      verify=interrupt_line_unchanged))

    # configuration request fields
    cases.append(Case("config read of Length 2", MALFORMED, False, lambda env, side: Stimulus(
        tlp=config_request(side, TlpType.CFG_READ_0, CFG_INTERRUPT, length=2), non_posted=True)))
    cases.append(Case("config write of Length 2", MALFORMED, False, lambda env, side: Stimulus(
        tlp=config_request(side, TlpType.CFG_WRITE_0, CFG_INTERRUPT, length=2, data=b"\x5a\0\0\0\x11\0\0\0"),
        non_posted=True), verify=interrupt_line_unchanged))
    cases.append(Case("config read with a Last DW BE", MALFORMED, False, lambda env, side: Stimulus(
        tlp=config_request(side, TlpType.CFG_READ_0, CFG_INTERRUPT, last_be=0xF), non_posted=True)))

    # byte enables
    cases.append(Case("write of Length 1 with a Last DW BE", MALFORMED, True, lambda env, side: Stimulus(
        tlp=make_request(side, TlpType.MEM_WRITE, window_address(side, 0, 0x40), 1, 0xF, 0x1, fill(env, 1)))))
    cases.append(Case("read of Length 1 with a Last DW BE", MALFORMED, False, bar0_read(0x000, 1, 0xF, 0xF)))
    cases.append(Case("write of Length 2 with zero First DW BE", MALFORMED, True, lambda env, side: Stimulus(
        tlp=make_request(side, TlpType.MEM_WRITE, window_address(side, 0, 0x40), 2, 0x0, 0xF, fill(env, 2)))))
    cases.append(Case("read of Length 2 with zero First DW BE", MALFORMED, False, bar0_read(0x000, 2, 0x0, 0xF)))
    cases.append(Case("write of Length 3 with zero Last DW BE", MALFORMED, True, lambda env, side: Stimulus(
        tlp=make_request(side, TlpType.MEM_WRITE, window_address(side, 0, 0x40), 3, 0xF, 0x0, fill(env, 3)))))
    cases.append(Case("read of Length 2 with zero Last DW BE", MALFORMED, False, bar0_read(0x020, 2, 0xF, 0x0)))

    # reserved Fmt and Type
    cases.append(Case("reserved Fmt 000 Type 00011", MALFORMED, True, reserved(0b000, 0b00011, 0)))
    cases.append(Case("reserved Fmt 010 Type 00011", MALFORMED, True, reserved(0b010, 0b00011, 1)))
    cases.append(Case("configuration Type with a 4 DW header", MALFORMED, True, reserved(0b001, 0b00100, 0)))
    cases.append(Case("completion Type with a 4 DW header", MALFORMED, True, reserved(0b011, 0b01010, 1)))
    cases.append(Case("reserved Fmt 110", MALFORMED, True, reserved(0b110, 0b00000, 1)))
    return cases


def unsupported_cases():
    cases = []

    def request(kind, address_of, length=1, first_be=0xF, last_be=0x0, data_dwords=0, **extra):
        def make(env, side):
            data = fill(env, data_dwords) if data_dwords else None
            tlp = make_request(side, kind, address_of(side), length, first_be, last_be, data, **extra)
            return Stimulus(tlp=tlp, non_posted=kind not in (TlpType.MEM_WRITE, TlpType.MEM_WRITE_64))
        return make

    bar0 = lambda offset: lambda side: side.host.bars[0] + offset
    window = lambda number, offset: lambda side: window_address(side, number, offset)

    cases.append(Case("I/O read", UNSUPPORTED, False, request(TlpType.IO_READ, lambda side: 0x0000_1000),
                      answer=CplStatus.UR))
    cases.append(Case("I/O write", UNSUPPORTED, False, request(TlpType.IO_WRITE, lambda side: 0x0000_1004,
                                                               data_dwords=1), answer=CplStatus.UR))
    cases.append(Case("locked read of window 0", UNSUPPORTED, False, request(
        TlpType.MEM_READ_LOCKED, window(0, 0x1F8), 2, 0xE, 0x7), answer=CplStatus.UR))
    cases.append(Case("locked read of window 1", UNSUPPORTED, False, request(
        TlpType.MEM_READ_LOCKED_64, window(1, 0x104), 1, 0x6, 0x0, tc=2), answer=CplStatus.UR))
    cases.append(Case("FetchAdd", UNSUPPORTED, False, request(TlpType.FETCH_ADD, window(0, 0x200), 1, 0x0, 0x0,
                                                              data_dwords=1), answer=CplStatus.UR))
    cases.append(Case("Swap with a 64-bit address", UNSUPPORTED, False, request(
        TlpType.SWAP_64, window(1, 0x208), 2, 0xF, 0xF, data_dwords=2), answer=CplStatus.UR))
    cases.append(Case("CAS", UNSUPPORTED, False, request(TlpType.CAS, window(0, 0x210), 4, 0xF, 0xF,
                                                         data_dwords=4), answer=CplStatus.UR))
    cases.append(Case("Type 1 config read", UNSUPPORTED, False, lambda env, side: Stimulus(
        tlp=config_request(side, TlpType.CFG_READ_1, CFG_INTERRUPT), non_posted=True), answer=CplStatus.UR))
    cases.append(Case("Type 1 config write", UNSUPPORTED, False, lambda env, side: Stimulus(
        tlp=config_request(side, TlpType.CFG_WRITE_1, CFG_INTERRUPT, data=b"\x5a\0\0\0"), non_posted=True),
        answer=CplStatus.UR, verify=interrupt_line_unchanged))

    def prefixed(kind, data_dwords):
        def make(env, side):
            inner = make_request(side, kind, window_address(side, 0, 0x300), max(data_dwords, 1), 0xF,
                                 0xF if data_dwords > 1 else 0, fill(env, data_dwords) if data_dwords else None)
            prefix = 0b100 << 29 | 0b10000 << 24 | 0x00_0042  # extended TPH prefix
            # The bridge cannot find the header behind a prefix, so it cannot tell a read from a write
            # and returns no grant for it. The controller sends every prefixed TLP without one.
            key = None if data_dwords else (int(inner.requester_id), inner.tag)
            return Stimulus(dwords=[prefix] + header_dwords(inner), payload=bytes(inner.data), request_key=key)
        return make

    cases.append(Case("write with a TLP prefix", UNSUPPORTED, True, prefixed(TlpType.MEM_WRITE, 4)))
    cases.append(Case("read with a TLP prefix", UNSUPPORTED, False, prefixed(TlpType.MEM_READ, 0)))
    cases.append(Case("window write with AT translated", UNSUPPORTED, True, request(
        TlpType.MEM_WRITE, window(0, 0x400), 2, 0xF, 0xF, data_dwords=2, at=TlpAt.TRANSLATED)))
    cases.append(Case("BAR0 read with AT translation request", UNSUPPORTED, False, lambda env, side: Stimulus(
        tlp=make_request(side, memory_kind(side.host.bars[0], False), side.host.bars[0] + 0x8, 1, 0xC, 0x0,
                         at=TlpAt.TRANSLATE_REQ), non_posted=True), answer=CplStatus.UR))
    return cases


def routing_cases():
    cases = []

    def write(address_of, dwords=4, **extra):
        def make(env, side):
            address = address_of(side)
            return Stimulus(tlp=make_request(side, memory_kind(address, True), address, dwords, 0xF, 0xF if dwords > 1 else 0,
                                             fill(env, dwords), **extra))
        return make

    def read(address_of, length=1, first_be=0xF, last_be=0x0, **extra):
        def make(env, side):
            address = address_of(side)
            return Stimulus(tlp=make_request(side, memory_kind(address, False), address, length, first_be, last_be, **extra),
                            non_posted=True)
        return make

    window = lambda number, offset, segment=None: lambda side: window_address(side, number, offset, segment)
    foreign = PcieId(0x55, 0x1C, 3)

    cases.append(Case("write to no BAR", NO_BAR, True, write(lambda side: NO_BAR_32)))

    def lane_three_driven(env, side):
        tlp = write(lambda side: NO_BAR_32 + 0x100, 2)(env, side).tlp
        return Stimulus(dwords=header_dwords(tlp) + [0xDEAD_BEEF], payload=bytes(tlp.data))

    cases.append(Case("write to no BAR with tdata[127:96] driven", NO_BAR, True, lane_three_driven))
    cases.append(Case("read of no BAR above 4 GB", NO_BAR, False, read(lambda side: NO_BAR_64 + 0x44, 3, 0x8, 0x1),
                      answer=CplStatus.UR))
    cases.append(Case("window write with Memory Space Enable clear", MEMORY_OFF, True, write(window(0, 0x500)),
                      setup=memory_off, cleanup=memory_on))
    cases.append(Case("BAR0 read with Memory Space Enable clear", MEMORY_OFF, False,
                      read(lambda side: side.host.bars[0] + 0x0, 2, 0xF, 0xF), answer=CplStatus.UR,
                      setup=memory_off, cleanup=memory_on))

    def bar0_write_rid_control(env, side):
        address = side.host.bars[0] + REG_RID_CTRL
        return Stimulus(tlp=make_request(side, memory_kind(address, True), address, 1, 0xF, 0, (1).to_bytes(4, "little")))

    cases.append(Case("BAR0 write with Memory Space Enable clear", MEMORY_OFF, True, bar0_write_rid_control,
                      setup=memory_off, cleanup=memory_on, verify=rid_control_clear))
    cases.append(Case("window write from a requester not in the table", RID_MISS, True,
                      write(window(0, 0x600), 8, requester_id=foreign), setup=rid_table_on, cleanup=rid_table_off))
    cases.append(Case("window read from a requester not in the table", RID_MISS, False,
                      read(window(1, 0x600), 2, 0xF, 0xF, requester_id=foreign), answer=CplStatus.UR,
                      setup=rid_table_on, cleanup=rid_table_off))
    cases.append(Case("write to an invalid segment", INVALID_SEGMENT, True,
                      write(window(0, 0x700, UNPROGRAMMED[0]), 16)))
    cases.append(Case("read of an invalid segment", INVALID_SEGMENT, False,
                      read(window(1, 0x700, UNPROGRAMMED[1])), answer=CplStatus.UR))
    cases.append(Case("window write with far Bus Master Enable clear", MASTER_OFF, True, write(window(1, 0x800)),
                      setup=far_master_off, cleanup=far_master_on))
    cases.append(Case("window read with far Bus Master Enable clear", MASTER_OFF, False,
                      read(window(0, 0x800)), answer=CplStatus.UR, setup=far_master_off, cleanup=far_master_on))
    # window reads are forwarded, and are here to show that they are not logged as errors
    cases.append(Case("window read", 0, False, read(window(0, 0x904), 3, 0xE, 0x3, tc=3, attr=TlpAttr.NS),
                      answer=CplStatus.SC, read_window=0))
    cases.append(Case("window read above 4 GB with a 10-bit tag", 0, False,
                      read(window(1, 0xA08), 16, 0xC, 0xF, tc=5, attr=TlpAttr.RO | TlpAttr.IDO, tag=0x2A7),
                      answer=CplStatus.SC, read_window=1))
    return cases


def local_cases():
    cases = []

    def bar0(side, offset):
        return side.host.bars[0] + offset

    def bar0_kind(side, write):
        return memory_kind(side.host.bars[0], write)

    cases.append(Case("BAR0 read of 3 DW", BAR0_LENGTH, False, lambda env, side: Stimulus(
        tlp=make_request(side, bar0_kind(side, False), bar0(side, 0x024), 3, 0xF, 0xF, tc=1), non_posted=True),
        answer=CplStatus.CA))

    def long_table_write(env, side):
        offset = REG_SEG_TABLE[0] + 8 * SEGMENT[0]
        data = struct.pack("<LLL", 0, 0, 0xFFF0_0000 | SEG_VALID)
        return Stimulus(tlp=make_request(side, bar0_kind(side, True), bar0(side, offset), 3, 0xF, 0xF, data))

    cases.append(Case("BAR0 write of 3 DW", BAR0_LENGTH, True, long_table_write, verify=segment_unchanged))

    def poisoned_config_write(env, side):
        tlp = config_request(side, TlpType.CFG_WRITE_0, CFG_INTERRUPT, data=b"\x5a\0\0\0",
                             target=PcieId(0x77, 0x1E, 0), ep=True)
        return Stimulus(tlp=tlp, non_posted=True)

    cases.append(Case("poisoned config write", POISONED, False, poisoned_config_write, answer=CplStatus.UR,
                      verify=interrupt_line_unchanged))

    def poisoned_table_write(env, side):
        offset = REG_SEG_TABLE[0] + 8 * SEGMENT[0]
        return Stimulus(tlp=make_request(side, bar0_kind(side, True), bar0(side, offset), 2, 0xF, 0xF,
                                         bytes(8), ep=True))

    cases.append(Case("poisoned BAR0 write", POISONED, True, poisoned_table_write, verify=segment_unchanged))
    cases.append(Case("config read of function 1", BAD_FUNCTION, False, lambda env, side: Stimulus(
        tlp=config_request(side, TlpType.CFG_READ_0, 0x00, function=1), non_posted=True), answer=CplStatus.UR))
    cases.append(Case("config write of function 1", BAD_FUNCTION, False, lambda env, side: Stimulus(
        tlp=config_request(side, TlpType.CFG_WRITE_0, CFG_INTERRUPT, data=b"\x5a\0\0\0", function=1),
        non_posted=True), answer=CplStatus.UR, verify=interrupt_line_unchanged))

    cases.append(Case("poisoned window write", 0, True, lambda env, side: Stimulus(tlp=make_request(
        side, TlpType.MEM_WRITE, window_address(side, 0, 0xB00), 8, 0xF, 0xF, fill(env, 8), ep=True)),
        forwarded=1))

    def message(kind, code, data_dwords):
        def make(env, side):
            tlp = TnbTlp()
            tlp.fmt_type = kind
            tlp.requester_id = side.host.requester_id
            tlp.message_code = code
            tlp.length = data_dwords
            tlp.data = bytearray(fill(env, data_dwords))
            return Stimulus(tlp=tlp)
        return make

    cases.append(Case("PME_Turn_Off message from the host", 0, True, message(TlpType.MSG_BCAST, 0x19, 0)))
    cases.append(Case("Set_Slot_Power_Limit message from the host", 0, True,
                      message(TlpType.MSG_DATA_LOCAL, 0x50, 1)))

    def completion(kind, status, data_dwords):
        def make(env, side):
            tlp = TnbTlp()
            tlp.fmt_type = kind
            tlp.status = status
            tlp.completer_id = PcieId(0x3C, 0x02, 0)
            tlp.requester_id = side_id(side)
            tlp.tag = 0x15
            tlp.byte_count = 4 * max(data_dwords, 1)
            tlp.lower_address = 0x10
            tlp.length = data_dwords
            tlp.data = bytearray(fill(env, data_dwords))
            return Stimulus(tlp=tlp)
        return make

    cases.append(Case("completion without data and no read outstanding", UNEXPECTED_CPL, True,
                      completion(TlpType.CPL, CplStatus.UR, 0)))
    cases.append(Case("completion with data and no read outstanding", UNEXPECTED_CPL, True,
                      completion(TlpType.CPL_DATA, CplStatus.SC, 2)))
    return cases


# ERROR STATE ACCESS
async def clear_error_state(side):
    host = side.host
    await host.bar0_write(REG_ERR_CAUSE, [ERR_VALID])
    await host.bar0_write(REG_CNT_MALFORMED, [0, 0])
    await host.bar0_write(REG_CNT_SEG_DROP, [0, 0])
    await host.cfg_write(CFG_DEVICE_CONTROL, 0xF << 16, be=0x4)
    await host.cfg_write(CFG_COMMAND, STATUS_TARGET_ABORT | STATUS_SYSTEM_ERROR, be=0x8)


async def set_reporting(side, reporting):
    control = (side.state.device_control & ~REPORT_BITS) | reporting.control()
    await side.host.cfg_write(CFG_DEVICE_CONTROL, control, be=0x3)
    await set_command(side, clear=COMMAND_SERR, add=COMMAND_SERR if reporting.serr else 0)


async def read_error_log(side):
    cause, header0 = await side.host.bar0_read(REG_ERR_CAUSE, 2)
    header1, header2 = await side.host.bar0_read(REG_ERR_HDR0 + 4, 2)
    header3, = await side.host.bar0_read(REG_ERR_HDR0 + 12)
    return cause, [header0, header1, header2, header3]


async def read_counters(side):
    values = await side.host.bar0_read(REG_CNT_MALFORMED, 2) + await side.host.bar0_read(REG_CNT_SEG_DROP, 2)
    return dict(zip(COUNTERS, values))


async def read_status(side):
    control = await side.host.cfg_read(CFG_DEVICE_CONTROL)
    command = await side.host.cfg_read(CFG_COMMAND)
    return control >> 16 & 0xF, command


def messages_since(side, mark):
    return [tlp for _, tlp in side.ctrl.tx_log[mark:] if tlp.is_message()]


def writes_since(side, mark):
    return [tlp for _, tlp in side.ctrl.tx_log[mark:]
            if not tlp.is_message() and tlp.fmt_type in (TlpType.MEM_WRITE, TlpType.MEM_WRITE_64)]


def check_message(side, tlp, code):
    problems = []
    if tlp.fmt_type != TlpType.MSG_TO_RC:
        problems.append(f"routing {tlp.fmt_type.name}")
    if tlp.message_code != code:
        problems.append(f"code {tlp.message_code:#x}")
    if tlp.requester_id != side_id(side):
        problems.append(f"requester {tlp.requester_id}")
    if tlp.length or tlp.tc or tlp.attr or tlp.ep or tlp.message_field:
        problems.append(f"length {tlp.length} tc {tlp.tc} attr {tlp.attr} ep {tlp.ep} "
                        f"DW2/3 {tlp.message_field:#x}")
    return problems


# ONE CASE
def good_write(env, side, number):
    offset = 0x2_0000 + 0x100 * (number % 0x400)
    return side.host.window_write(0, (SEGMENT[0] << SEG_SHIFTS[0]) + offset, fill(env, 16))


async def run_case(env, side, case, reporting, number):
    """Run one error case and return what went wrong, as text."""
    label = f"side {side.name}, {case.name}, reporting {'on' if reporting != ALL_CLEAR else 'off'}"
    env.log.info("case: %s", label)
    host = side.host
    errors_before = len(env.scoreboard.errors)
    await clear_error_state(side)
    await set_reporting(side, reporting)
    await env.quiesce()

    peer_mark = len(side.peer.ctrl.tx_log)
    good_write(env, side, 2 * number)
    if case.setup:
        await env.quiesce()
        await case.setup(env, side)
    mark = len(side.ctrl.tx_log)

    stimulus = case.make(env, side)
    completion = None
    if case.answer is not None:
        completion = await host.request(stimulus.tlp)
    elif stimulus.tlp is not None:
        host.send(stimulus.tlp)
    else:
        host.send_raw(stimulus.dwords, stimulus.payload, stimulus.payload_beats, stimulus.non_posted)

    if case.cleanup:
        await env.quiesce()
        await case.cleanup(env, side)
    good_write(env, side, 2 * number + 1)
    await env.quiesce()
    failures = []

    # completion or its absence
    if case.answer is not None and case.read_window is not None:
        want = expected_read_answer(side, stimulus.tlp, case.read_window)
        failures += [f"completion {text}" for text in completion_differences(want, completion)]
        pieces = [tlp for _, tlp in side.peer.ctrl.tx_log[peer_mark:]
                  if tlp.fmt_type in (TlpType.MEM_READ, TlpType.MEM_READ_64)]
        if len(pieces) != 1:
            failures.append(f"{len(pieces)} read requests on TX {side.peer.name}, expected one piece")
    elif case.answer is not None:
        want = expected_refusal(stimulus.tlp, side_id(side), case.answer)
        failures += [f"completion {text}" for text in completion_differences(want, completion)]
    elif stimulus.key() is not None:
        requester, tag = stimulus.key()
        answered = [tlp for _, tlp in side.ctrl.tx_log[mark:]
                    if tlp.is_completion() and tlp.tag == tag and int(tlp.requester_id) == requester]
        if answered:
            failures.append(f"a dropped request was answered: {answered[0].summary()}")

    # the request itself on the far side, and the two good writes around it
    forwarded = writes_since(side.peer, peer_mark)
    if len(forwarded) != 2 + case.forwarded:
        failures.append(f"{len(forwarded)} writes on TX {side.peer.name}, expected {2 + case.forwarded}")
    elif case.forwarded and not forwarded[1].ep:
        failures.append("poisoned write forwarded without EP")

    # log, counters and status
    cause, header = await read_error_log(side)
    if case.cause:
        if cause != ERR_VALID | case.cause:
            failures.append(f"ERR_CAUSE {cause:#x}, expected {ERR_VALID | case.cause:#x}")
        elif header != stimulus.header():
            failures.append(f"ERR_HDR {' '.join(f'{d:08x}' for d in header)}, expected "
                            f"{' '.join(f'{d:08x}' for d in stimulus.header())}")
    elif cause & ERR_VALID:
        failures.append(f"ERR_CAUSE {cause:#x} for a TLP that is not an error")

    counters = await read_counters(side)
    counter = expected_counter(case.cause, case.posted)
    for offset, value in counters.items():
        want = 1 if offset == counter else 0
        if value != want:
            failures.append(f"counter at {offset:#x} is {value}, expected {want}")

    device_status, status = await read_status(side)
    if device_status != expected_device_status(case.cause):
        failures.append(f"Device Status {device_status:#x}, expected {expected_device_status(case.cause):#x}")
    codes = expected_messages(case.cause, reporting)
    target_abort = case.cause == BAR0_LENGTH
    system_error = reporting.serr and bool(set(codes) & {ERR_FATAL, ERR_NONFATAL})
    if bool(status & STATUS_TARGET_ABORT) != target_abort:
        failures.append(f"Signaled Target Abort {bool(status & STATUS_TARGET_ABORT)}, expected {target_abort}")
    if bool(status & STATUS_SYSTEM_ERROR) != system_error:
        failures.append(f"Signaled System Error {bool(status & STATUS_SYSTEM_ERROR)}, expected {system_error}")

    # error messages
    sent = messages_since(side, mark)
    if [tlp.message_code for tlp in sent] != codes:
        failures.append(f"messages {[hex(tlp.message_code) for tlp in sent]}, expected {[hex(c) for c in codes]}")
    for tlp in sent:
        failures += [f"message {text}" for text in check_message(side, tlp, tlp.message_code)]
    if messages_since(side.peer, peer_mark):
        failures.append(f"an error message left on side {side.peer.name}")

    if case.verify:
        try:
            await case.verify(env, side)
        except AssertionError as error:
            failures.append(str(error))
    await env.quiesce()
    if side.ctrl.grants != 32:
        failures.append(f"{side.ctrl.grants} unused NP grants after the request was handled, expected 32")
    failures += [f"scoreboard: {text}" for text in env.scoreboard.errors[errors_before:]]
    return [f"{label}: {text}" for text in failures]


# SETUP
async def start(dut, seed, watchdog):
    env = Env(dut, seed=seed, watchdog=watchdog)
    env.backpressure(tx_pause=0.3, rx_gaps=0.25)
    await env.reset()
    await env.enumerate()
    for side in env.sides:
        for window in (0, 1):
            await env.program_segment(side, window, SEGMENT[window], SEGMENT_BASE[window] ^ side_mask(side))
    env.interrupt_lines = {side.name: await side.host.cfg_read(CFG_INTERRUPT) for side in env.sides}
    await env.quiesce()
    return env


async def run_cases(dut, seed, cases, watchdog=400_000):
    env = await start(dut, seed, watchdog)
    failures = []
    number = 0
    for index, case in enumerate(cases):
        for turn, reporting in enumerate((ALL_ENABLED, ALL_CLEAR)):
            side = env.sides[(index + turn) % 2]
            failures += await run_case(env, side, case, reporting, number)
            number += 1
    assert not failures, f"{len(failures)} failure(s):\n  " + "\n  ".join(failures)
    env.check()


# TESTS
@cocotb.test()
async def test_malformed_tlps_dropped_and_logged(dut):
    await run_cases(dut, "malformed_garnet", malformed_cases(), watchdog=600_000)


@cocotb.test()
async def test_unsupported_types_refused(dut):
    await run_cases(dut, "unsupported_heron", unsupported_cases())


@cocotb.test()
async def test_routing_and_window_refusals(dut):
    await run_cases(dut, "refusals_quartz", routing_cases())


@cocotb.test()
async def test_register_poison_function_and_completion_errors(dut):
    await run_cases(dut, "local_errors_sorrel", local_cases())


@cocotb.test()
async def test_error_message_enables_every_combination(dut):
    env = await start(dut, "enables_juniper", watchdog=400_000)
    classes = [
        # a malformed write, a posted UR drop, a posted CA drop and an unexpected completion
        ("fatal", MALFORMED, lambda env, side: Stimulus(tlp=make_request(
            side, TlpType.MEM_WRITE, window_address(side, 0, 0x40), 1, 0xF, 0x3, fill(env, 1)))),
        ("non-fatal UR", NO_BAR, lambda env, side: Stimulus(tlp=make_request(
            side, TlpType.MEM_WRITE, NO_BAR_32 + 0x40, 1, 0xF, 0x0, fill(env, 1)))),
        ("non-fatal CA", BAR0_LENGTH, lambda env, side: Stimulus(tlp=make_request(
            side, memory_kind(side.host.bars[0], True), side.host.bars[0] + 0x240, 4, 0xF, 0xF, fill(env, 4)))),
        ("correctable", UNEXPECTED_CPL, local_cases()[-1].make),
    ]
    seen = set()
    for index, (name, cause, make) in enumerate(classes):
        for bits in range(32):
            side = env.sides[(index + bits) % 2]
            reporting = Reporting.from_bits(bits)
            await clear_error_state(side)
            await set_reporting(side, reporting)
            await env.quiesce()
            mark = len(side.ctrl.tx_log)
            stimulus = make(env, side)
            side.host.send(stimulus.tlp)
            await env.quiesce()
            codes = [tlp.message_code for tlp in messages_since(side, mark)]
            want = expected_messages(cause, reporting)
            assert codes == want, f"{name} with {reporting}: messages {codes}, expected {want}"
            device_status, status = await read_status(side)
            assert device_status == expected_device_status(cause), \
                f"{name} with {reporting}: Device Status {device_status:#x}"
            system_error = reporting.serr and bool(want) and want[0] != ERR_COR
            assert bool(status & STATUS_SYSTEM_ERROR) == system_error, \
                f"{name} with {reporting}: Signaled System Error {bool(status & STATUS_SYSTEM_ERROR)}"
            seen.add((name, bool(want)))
    # every class both sends and holds back its message somewhere in the sweep
    assert len(seen) == 2 * len(classes), f"message cover points hit: {sorted(seen)}"
    env.check()


@cocotb.test()
async def test_error_log_holds_first_until_rearmed(dut):
    env = await start(dut, "first_error_wren", watchdog=200_000)
    for side in env.sides:
        host = side.host
        await clear_error_state(side)
        first = make_request(side, TlpType.MEM_WRITE, NO_BAR_32 + 0x80, 2, 0xF, 0xF, fill(env, 2))
        second = make_request(side, TlpType.MEM_WRITE, window_address(side, 0, 0x40), 2, 0x0, 0xF, fill(env, 2))
        third = make_request(side, TlpType.MEM_WRITE, window_address(side, 0, 0x100, UNPROGRAMMED[0]), 1, 0xF, 0,
                             fill(env, 1))
        host.send(first)
        host.send(second)
        host.send(second)
        await env.quiesce()

        cause, header = await read_error_log(side)
        assert cause == ERR_VALID | NO_BAR and header == header_dwords(first) + [0], \
            f"side {side.name}: log {cause:#x} {header} holds a later error, first was no BAR hit"

        # writes of 0 to bit 31 leave the log alone
        await host.bar0_write(REG_ERR_CAUSE, [0x0000_000F])
        await host.bar0_write(REG_ERR_HDR0, [0xFFFF_FFFF])
        cause, header = await read_error_log(side)
        assert cause == ERR_VALID | NO_BAR and header == header_dwords(first) + [0], \
            f"side {side.name}: log changed by a write without bit 31: {cause:#x} {header}"

        await host.bar0_write(REG_ERR_CAUSE, [ERR_VALID])
        cause, header = await read_error_log(side)
        assert not cause & ERR_VALID and header == [0, 0, 0, 0], \
            f"side {side.name}: ERR_CAUSE {cause:#x} ERR_HDR {header} after writing 1 to bit 31"

        host.send(third)
        host.send(first)
        await env.quiesce()
        cause, header = await read_error_log(side)
        assert cause == ERR_VALID | INVALID_SEGMENT and header == header_dwords(third) + [0], \
            f"side {side.name}: re-armed log holds {cause:#x} {header}, expected the invalid segment write"

        # counters count every error, keep their value when read and clear on any write
        counters = await read_counters(side)
        assert counters[REG_CNT_MALFORMED] == 2 and counters[REG_CNT_REFUSED] == 2 \
            and counters[REG_CNT_SEG_DROP] == 1, f"side {side.name}: counters {counters}"
        again = await read_counters(side)
        assert again == counters, f"side {side.name}: counters changed by a read: {counters} then {again}"
        await host.bar0_write(REG_CNT_MALFORMED, [0x1234_5678])
        await host.bar0_write(REG_CNT_SEG_DROP, [0xFFFF_FFFF])
        counters = await read_counters(side)
        assert counters[REG_CNT_MALFORMED] == 0 and counters[REG_CNT_REFUSED] == 2 \
            and counters[REG_CNT_SEG_DROP] == 0, f"side {side.name}: counters after writes {counters}"

        # the other side logged nothing
        peer_cause, = await side.peer.host.bar0_read(REG_ERR_CAUSE)
        assert side is env.b or not peer_cause & ERR_VALID, f"side {side.peer.name} logged {peer_cause:#x}"
    env.check()


@cocotb.test()
async def test_error_message_sent_once_while_pending(dut):
    env = await start(dut, "pending_message_alder", watchdog=200_000)
    for side in env.sides:
        await clear_error_state(side)
        await set_reporting(side, ALL_ENABLED)
        await env.quiesce()
        mark = len(side.ctrl.tx_log)

        # TX held, so each message stays pending while the later errors arrive
        side.ctrl.tx_pause(0)
        side.ctrl.sink.pause = True
        for number in range(4):
            side.host.send(make_request(side, TlpType.MEM_WRITE, window_address(side, 0, 0x40 + 8 * number), 2,
                                        0x0, 0xF, fill(env, 2)))
            side.host.send(make_request(side, TlpType.MEM_WRITE, NO_BAR_32 + 0x40 * number, 1, 0xF, 0,
                                        fill(env, 1)))
            side.host.send(local_cases()[-1].make(env, side).tlp)
        await env.cycles(400)
        assert len(side.ctrl.tx_log) == mark, f"TX {side.name} sent while tready was low"
        side.ctrl.sink.pause = False
        side.ctrl.tx_pause(0.3)
        await env.quiesce()

        # one of each, in the order of the first error of each kind
        codes = [tlp.message_code for tlp in messages_since(side, mark)]
        assert codes == [ERR_FATAL, ERR_NONFATAL, ERR_COR], \
            f"side {side.name}: messages {[hex(code) for code in codes]} for errors raised while each was pending"

        # a new error after the message has gone sends it again
        mark = len(side.ctrl.tx_log)
        side.host.send(make_request(side, TlpType.MEM_WRITE, NO_BAR_32, 1, 0xF, 0, fill(env, 1)))
        await env.quiesce()
        codes = [tlp.message_code for tlp in messages_since(side, mark)]
        assert codes == [ERR_NONFATAL], f"side {side.name}: messages {codes} for a later error"
    env.check()


# BACK-TO-BACK MESSAGES
DEVICE_STATUS_OF = {ERR_FATAL: DEVSTS_FATAL, ERR_NONFATAL: DEVSTS_NONFATAL | DEVSTS_UR, ERR_COR: DEVSTS_COR}
COUNTER_OF = {ERR_FATAL: REG_CNT_MALFORMED, ERR_NONFATAL: REG_CNT_REFUSED, ERR_COR: REG_CNT_UNEXP_CPL}
KIND_NAMES = {ERR_FATAL: "ERR_FATAL", ERR_NONFATAL: "ERR_NONFATAL", ERR_COR: "ERR_COR"}
ERROR_SETTLE = 200  # cycles allowed after the last RX beat for every error of a burst to be logged


def kind_name(code):
    return KIND_NAMES.get(code, f"message {code:#x}")


def send_error(env, side, code):
    """Queue one posted TLP on RX whose error asks for the message code, in one of two forms."""
    rng = env.rng
    host = side.host
    short = rng.random() < 0.5
    if code == ERR_FATAL:
        if short:
            base = make_request(side, TlpType.MEM_READ, window_address(side, 0, 0x900), 1, 0xF, 0x0)
            host.send_raw(raw_header(base, fmt=0b000, kind=0b00011))
        else:
            address = window_address(side, 0, 0x40 + 4 * rng.randrange(64))
            host.send(make_request(side, TlpType.MEM_WRITE, address, 1, 0xF, 0x3, fill(env, 1)))
    elif code == ERR_NONFATAL:
        address = (NO_BAR_32 if short else NO_BAR_64) + 8 * rng.randrange(64)
        dwords = 1 if short else 2
        host.send(make_request(side, memory_kind(address, True), address, dwords, 0xF, 0xF if dwords > 1 else 0,
                               fill(env, dwords)))
    else:
        tlp = TnbTlp()
        tlp.fmt_type = TlpType.CPL if short else TlpType.CPL_DATA
        tlp.status = CplStatus.UR if short else CplStatus.SC
        tlp.completer_id = PcieId(0x3C, 0x02, 0)
        tlp.requester_id = side_id(side)
        tlp.tag = rng.randrange(0x100)
        tlp.length = 0 if short else 2
        tlp.byte_count = 4 if short else 8
        tlp.lower_address = 0x10
        tlp.data = bytearray(fill(env, tlp.length))
        host.send(tlp)


def sequence_problems(errors, messages):
    """Rules that hold whatever the latency from RX to the error log, as text for each one broken.

    errors holds (RX header cycle, code) in RX order and messages (TX header cycle, code) in TX order.
    Each message answers its own error of its kind, received before the message, in the order of those
    errors and starting with the first error of each kind. An error received once the last message of
    its kind has started owes another message."""
    problems = []
    first = {}
    for index, (_, code) in enumerate(errors):
        first.setdefault(code, index)
    position = 0
    answered = set()
    for cycle, code in messages:
        match = next((index for index in range(position, len(errors)) if errors[index][1] == code), None)
        if match is None:
            problems.append(f"{kind_name(code)} in cycle {cycle} answers no error of its kind raised after the "
                            f"errors answered by the messages before it")
            continue
        if code not in answered and match != first[code]:
            problems.append(f"the first {kind_name(code)} left after messages for errors raised later than the "
                            f"first error of its kind")
        if errors[match][0] >= cycle:
            problems.append(f"{kind_name(code)} in cycle {cycle} left before an error of its kind was received "
                            f"(first candidate received in cycle {errors[match][0]})")
        answered.add(code)
        position = match + 1
    for code in first:
        starts = [cycle for cycle, kind in messages if kind == code]
        late = [cycle for cycle, kind in errors if kind == code and (not starts or cycle >= starts[-1])]
        if late:
            after = f"after the last one started in cycle {starts[-1]}" if starts else "and none was sent"
            problems.append(f"{len(late)} error(s) of kind {kind_name(code)} received from cycle {late[0]} "
                            f"{after}, so a new message was owed")
    return problems


def idle_between(messages):
    return [later - earlier - 1 for (earlier, _), (later, _) in zip(messages, messages[1:])]


async def message_burst(env, side, codes, hold_tx=False):
    """Raise errors of the given codes back to back on RX X; returns (errors, messages, other TX TLPs)."""
    ctrl = side.ctrl
    rx_mark = len(ctrl.rx_log)
    tx_mark = len(ctrl.tx_log)
    if hold_tx:
        ctrl.tx_pause(0)
        ctrl.sink.pause = True
    for code in codes:
        send_error(env, side, code)
    if hold_tx:
        await env.wait_for(lambda: ctrl.rx_idle() and len(ctrl.rx_log) - rx_mark == len(codes), 4_000,
                           f"RX {side.name}: the burst taken")
        await env.cycles(ERROR_SETTLE)
        assert len(ctrl.tx_log) == tx_mark and not ctrl.tx_beats, f"TX {side.name} sent while tready was low"
        ctrl.sink.pause = False
    await env.quiesce()
    received = ctrl.rx_log[rx_mark:]
    assert len(received) == len(codes), f"RX {side.name}: {len(received)} TLPs taken for a burst of {len(codes)}"
    errors = [(cycle, code) for (cycle, _), code in zip(received, codes)]
    sent = ctrl.tx_log[tx_mark:]
    messages = [(cycle, tlp) for cycle, tlp in sent if tlp.is_message()]
    others = [tlp for _, tlp in sent if not tlp.is_message()]
    return errors, messages, others


@cocotb.test()
async def test_error_messages_back_to_back_all_three_kinds(dut):
    env = await start(dut, "back_to_back_larch", watchdog=900_000)
    failures = []
    for side in env.sides:
        rng = env.rng
        ctrl = side.ctrl
        await clear_error_state(side)
        await set_reporting(side, ALL_ENABLED)
        await env.quiesce()
        tally = {offset: 0 for offset in COUNTERS}
        peer_mark = len(side.peer.ctrl.tx_log)
        gaps_streamed = []
        gaps_pending = []
        repeats = coalesced = 0

        # Phases: every order of the three kinds with TX always ready, bursts raised while TX is held,
        # and longer bursts with repeats under TX always ready and under random backpressure
        rounds = [("streamed", list(order), False) for order in itertools.permutations(
            (ERR_FATAL, ERR_NONFATAL, ERR_COR))]
        rng.shuffle(rounds)
        for _ in range(4):
            codes = [ERR_FATAL, ERR_NONFATAL, ERR_COR] + [rng.choice((ERR_FATAL, ERR_NONFATAL, ERR_COR))
                                                          for _ in range(rng.randint(1, 6))]
            rng.shuffle(codes)
            rounds.append(("pending", codes, True))
        for number in range(8):
            codes = [ERR_FATAL, ERR_NONFATAL, ERR_COR] * 2 + [rng.choice((ERR_FATAL, ERR_NONFATAL, ERR_COR))
                                                              for _ in range(rng.randint(0, 4))]
            rng.shuffle(codes)
            rounds.append(("repeated, TX ready" if number % 2 else "repeated, backpressure", codes, False))

        for number, (phase, codes, hold_tx) in enumerate(rounds):
            label = f"side {side.name} round {number} ({phase}, errors {[kind_name(code) for code in codes]})"
            env.log.info("round: %s", label)
            backpressure = phase == "repeated, backpressure"
            ctrl.tx_pause(0.3 if backpressure else 0)
            ctrl.rx_gaps(0.25 if backpressure else 0)
            errors_before = len(env.scoreboard.errors)

            errors, messages, others = await message_burst(env, side, codes, hold_tx)
            seen = [(cycle, tlp.message_code) for cycle, tlp in messages]
            problems = []
            for _, tlp in messages:
                problems += [f"message {text}" for text in check_message(side, tlp, tlp.message_code)]
            if others:
                problems.append(f"{len(others)} other TLP(s) on TX {side.name}, first {others[0].summary()}")
            problems += sequence_problems(errors, seen)

            # exact expectations where the timing leaves one answer
            codes_seen = [code for _, code in seen]
            if phase == "streamed":
                if codes_seen != codes:
                    problems.append(f"messages {[kind_name(code) for code in codes_seen]}, expected one of each "
                                    f"in the order raised")
                gaps_streamed.append(idle_between(seen))
            elif phase == "pending":
                want = list(dict.fromkeys(codes))
                if codes_seen != want:
                    problems.append(f"messages {[kind_name(code) for code in codes_seen]} after the burst was "
                                    f"raised with every message pending, expected {[kind_name(c) for c in want]}")
                gaps_pending.append(idle_between(seen))
            else:
                repeats += len(seen) > 3
                coalesced += len(seen) < len(codes)

            # Device Status and Signaled System Error, cleared for the next round
            device_status, status = await read_status(side)
            want_status = 0
            for code in set(codes):
                want_status |= DEVICE_STATUS_OF[code]
            if device_status != want_status:
                problems.append(f"Device Status {device_status:#x}, expected {want_status:#x}")
            if not status & STATUS_SYSTEM_ERROR:
                problems.append("Signaled System Error clear with SERR# Enable set after ERR_FATAL and ERR_NONFATAL")
            if status & STATUS_TARGET_ABORT:
                problems.append("Signaled Target Abort set without a Completer Abort")
            await side.host.cfg_write(CFG_DEVICE_CONTROL, 0xF << 16, be=0x4)
            await side.host.cfg_write(CFG_COMMAND, STATUS_TARGET_ABORT | STATUS_SYSTEM_ERROR, be=0x8)

            # counters count every error, including those whose message was pending
            for code in codes:
                tally[COUNTER_OF[code]] += 1
            counters = await read_counters(side)
            for offset, value in counters.items():
                if value != tally[offset] or value != side.state.counters[offset]:
                    problems.append(f"counter at {offset:#x} is {value}, expected {tally[offset]} "
                                    f"(model {side.state.counters[offset]})")
            problems += [f"scoreboard: {text}" for text in env.scoreboard.errors[errors_before:]]
            failures += [f"{label}: {text}" for text in problems]

        if messages_since(side.peer, peer_mark):
            failures.append(f"side {side.name}: an error message left on TX {side.peer.name}")
        env.log.info("side %s: %d bursts sent a kind twice, %d bursts merged an error into a pending message",
                     side.name, repeats, coalesced)
        env.log.info("RESULT side %s error messages, idle cycles between consecutive messages on TX %s with tready "
                     "always high: errors back to back on RX %s, per order %s; all three pending when TX opens %s",
                     side.name, side.name, side.name, gaps_streamed, gaps_pending)
        ctrl.tx_pause(0.3)
        ctrl.rx_gaps(0.25)
    assert not failures, f"{len(failures)} failure(s):\n  " + "\n  ".join(failures)
    env.check()
