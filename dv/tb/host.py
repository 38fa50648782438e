from cocotb.triggers import Event
from cocotbext.pcie.core.tlp import CplStatus, TlpAttr, TlpType
from cocotbext.pcie.core.utils import PcieId

from .model import COMPLETION_TYPES, MEMORY_WRITES, MESSAGE_TYPES, RxItem, lowest_enabled, request_byte_count
from .tlp_stream import build_frame, frame_payload_beats, header_dwords, tlp_to_frame, TnbTlp

TAGS = 256


class RequestAborted(Exception):
    """A request whose completion was lost to a global reset."""


class ReadHandle:
    """Completions of one memory read, collected until its byte count is covered or a completion without data ends it."""

    def __init__(self, tlp):
        self.request = tlp
        self.byte_count = request_byte_count(tlp.length, tlp.first_be, tlp.last_be)
        self.first_byte = tlp.address + lowest_enabled(tlp.first_be)
        self.completions = []
        self.remaining = self.byte_count
        self.data = bytearray()
        self.aborted = False
        self.done = Event()

    def take(self, completion):
        """Add one completion; returns True once the read is finished."""
        if completion is None:
            self.aborted = True
            self.done.set()
            return True
        self.completions.append(completion)
        if completion.fmt_type != TlpType.CPL_DATA:
            self.remaining = 0
        else:
            offset = completion.lower_address & 0x3
            carried = min(4 * completion.length - offset, self.remaining)
            self.data.extend(completion.data[offset:offset + carried])
            self.remaining -= carried
        if self.remaining <= 0:
            self.done.set()
            return True
        return False

    @property
    def finished(self):
        return self.done.is_set()

    @property
    def status(self):
        """Status of the answer: SC for data, otherwise the status of the completion without data."""
        last = self.completions[-1] if self.completions else None
        return None if last is None else last.status

    @property
    def poisoned(self):
        return [completion.ep for completion in self.completions]

    async def wait(self):
        await self.done.wait()
        if self.aborted:
            raise RequestAborted(f"read tag {self.request.tag} lost to a reset")
        return self


class Host:
    """Root complex of one side: configuration, BAR0 and window traffic on that side's RX."""

    def __init__(self, env, side):
        self.env = env
        self.side = side
        self.requester_id = PcieId(0, 0, 0)
        self.target = PcieId(0, 0, 0)  # bus and device used in configuration requests
        self.bars = {0: 0, 2: 0, 4: 0}
        self.next_tag = 0

    # RAW ACCESS
    def allocate_tag(self, requester_id=None):
        requester = int(requester_id if requester_id is not None else self.requester_id)
        busy = self.env.scoreboard.waiters[self.side.name]
        for _ in range(TAGS):
            tag = self.next_tag
            self.next_tag = (self.next_tag + 1) % TAGS
            if (requester, tag) not in busy:
                return tag
        raise RuntimeError(f"side {self.side.name}: no free tag")

    def send(self, tlp):
        """Queue a TLP on RX; returns the frame, whose tx_complete event fires once its last beat is driven."""
        frame = tlp_to_frame(tlp)
        frame.tx_complete = Event()
        dwords = header_dwords(tlp)
        item = RxItem(dwords + [0] * (4 - len(dwords)), bytes(tlp.data) if tlp.has_data() else b"",
                      frame_payload_beats(frame), tlp)
        kind = (tlp.fmt, tlp.type)
        posted = kind in MEMORY_WRITES or kind in MESSAGE_TYPES or kind in COMPLETION_TYPES
        self.env.submit(self.side, frame, item, not posted)
        return frame

    def send_raw(self, dwords, payload=b"", payload_beats=None, non_posted=False):
        """Queue a TLP from raw header DWs, for headers that the Tlp class cannot build."""
        frame = build_frame(dwords, payload, payload_beats)
        frame.tx_complete = Event()
        # the log holds tdata[127:0] as driven, which for a TLP with a prefix is not its header
        driven = list(dwords[:4])
        item = RxItem(driven + [0] * (4 - len(driven)), bytes(payload), frame_payload_beats(frame), None)
        self.env.submit(self.side, frame, item, non_posted)
        return frame

    async def request(self, tlp):
        """Send a non-posted TLP and return its completion, matched by Requester ID and tag."""
        done = Event()
        result = []

        def deliver(completion):
            result.append(completion)
            done.set()

        self.env.scoreboard.wait_completion(self.side.name, tlp.requester_id, tlp.tag, deliver)
        self.send(tlp)
        await done.wait()
        if result[0] is None:
            raise RequestAborted(f"side {self.side.name}: tag {tlp.tag} lost to a reset")
        return result[0]

    def start_read(self, tlp):
        """Send a memory read and collect its completions in a ReadHandle."""
        handle = ReadHandle(tlp)
        scoreboard = self.env.scoreboard

        def deliver(completion):
            if not handle.take(completion):
                scoreboard.wait_completion(self.side.name, tlp.requester_id, tlp.tag, deliver)

        scoreboard.wait_completion(self.side.name, tlp.requester_id, tlp.tag, deliver)
        self.send(tlp)
        return handle

    # CONFIGURATION REQUESTS
    def config_tlp(self, kind, register, function=0, be=0xF, target=None):
        tlp = TnbTlp()
        tlp.fmt_type = kind
        tlp.requester_id = self.requester_id
        tlp.tag = self.allocate_tag()
        destination = target or self.target
        tlp.completer_id = PcieId(destination.bus, destination.device, function)
        tlp.address = register & 0xFFC
        tlp.first_be = be
        tlp.last_be = 0
        tlp.length = 1
        return tlp

    async def cfg_read(self, register, function=0, target=None):
        """Configuration read; the DW read, or None when the completion carries no data."""
        tlp = self.config_tlp(TlpType.CFG_READ_0, register, function, target=target)
        completion = await self.request(tlp)
        if completion.status != CplStatus.SC or len(completion.data) < 4:
            return None
        return int.from_bytes(completion.data[:4], "little")

    async def cfg_write(self, register, value, be=0xF, function=0, target=None):
        tlp = self.config_tlp(TlpType.CFG_WRITE_0, register, function, be, target)
        tlp.data = bytearray((value & 0xFFFFFFFF).to_bytes(4, "little"))
        return await self.request(tlp)

    # MEMORY REQUESTS
    def memory_tlp(self, write, address, wide=False):
        tlp = TnbTlp()
        long_form = wide or address >= 1 << 32
        if write:
            tlp.fmt_type = TlpType.MEM_WRITE_64 if long_form else TlpType.MEM_WRITE
        else:
            tlp.fmt_type = TlpType.MEM_READ_64 if long_form else TlpType.MEM_READ
        tlp.requester_id = self.requester_id
        return tlp

    async def bar0_read(self, offset, dwords=1, be=None):
        address = self.bars[0] + offset
        tlp = self.memory_tlp(False, address)
        tlp.tag = self.allocate_tag()
        tlp.address = address
        tlp.length = dwords
        tlp.first_be, tlp.last_be = be if be is not None else (0xF, 0xF if dwords > 1 else 0)
        completion = await self.request(tlp)
        return [int.from_bytes(completion.data[4 * n:4 * n + 4], "little") for n in range(len(completion.data) // 4)]

    async def bar0_write(self, offset, values, be=None):
        address = self.bars[0] + offset
        tlp = self.memory_tlp(True, address)
        tlp.address = address
        tlp.data = bytearray(b"".join((value & 0xFFFFFFFF).to_bytes(4, "little") for value in values))
        tlp.length = len(values)
        tlp.first_be, tlp.last_be = be if be is not None else (0xF, 0xF if len(values) > 1 else 0)
        frame = self.send(tlp)
        await frame.tx_complete.wait()

    def memory_write(self, address, data, ro=False, ns=False, ido=False, tc=0, ep=False, requester_id=None,
                     tag=0, wide=False, first_be=None, last_be=None):
        """Posted write of data at a byte address; returns the TLP sent."""
        tlp = self.memory_tlp(True, address, wide)
        tlp.set_addr_be_data(address, data)
        if first_be is not None:
            tlp.first_be = first_be
        if last_be is not None:
            tlp.last_be = last_be
        attr = TlpAttr(0)
        attr |= TlpAttr.RO if ro else 0
        attr |= TlpAttr.NS if ns else 0
        attr |= TlpAttr.IDO if ido else 0
        tlp.attr = attr
        tlp.tc = tc
        tlp.ep = ep
        tlp.tag = tag
        if requester_id is not None:
            tlp.requester_id = requester_id
        self.send(tlp)
        return tlp

    def window_write(self, window, offset, data, **attrs):
        """Posted write at the window's BAR base plus offset."""
        return self.memory_write(self.bars[2 + 2 * window] + offset, data, **attrs)

    def read_tlp(self, address, size=None, length=None, first_be=None, last_be=None, ro=False, ns=False, ido=False,
                 tc=0, ep=False, tag=None, requester_id=None, wide=False):
        """Memory read of size bytes at a byte address, or of length DWs with explicit byte enables."""
        tlp = self.memory_tlp(False, address, wide)
        if size is not None:
            tlp.set_addr_be(address, size)
        else:
            tlp.address = address & ~0x3
            tlp.length = length
            tlp.first_be = first_be
            tlp.last_be = last_be
        attr = TlpAttr(0)
        attr |= TlpAttr.RO if ro else 0
        attr |= TlpAttr.NS if ns else 0
        attr |= TlpAttr.IDO if ido else 0
        tlp.attr = attr
        tlp.tc = tc
        tlp.ep = ep
        if requester_id is not None:
            tlp.requester_id = requester_id
        tlp.tag = self.allocate_tag(tlp.requester_id) if tag is None else tag
        return tlp

    def window_read(self, window, offset, size=None, **fields):
        """Start a read at the window's BAR base plus offset; returns its ReadHandle."""
        return self.start_read(self.read_tlp(self.bars[2 + 2 * window] + offset, size, **fields))
