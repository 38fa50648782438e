import copy

import cocotb
from cocotb.triggers import Combine, Event, RisingEdge
from cocotbext.pcie.core.tlp import CplStatus

from tb.model import MASK32, MEMORY_READS, MEMORY_WRITES
from tb.msg_model import (
    MSIX_REGION, MSIX_VECTORS, MESSAGE_BLOCK, REG_DB_MASK, REG_DB_STATUS, REG_EVENT_VECTOR,
    REG_MSIX_PBA, REG_PEER_DB_SET, REG_PEER_SPAD, REG_SPAD, SPADS, entry_offset, is_peer_register,
)
from tb.tlp_stream import apply_care
from test_msg import pairs, posted_write_tlp, settle, start

MESSAGE_DWORDS = list(range(*MESSAGE_BLOCK, 4))
MSIX_DWORDS = list(range(*MSIX_REGION, 4))
REGION_DWORDS = MESSAGE_DWORDS + MSIX_DWORDS
PAGE = 0x1000
READ_WINDOW = 16  # reads a sweep keeps outstanding
READ_LIMIT = 4_000  # cycles for the reads outstanding to be answered


def crosses_page(offset, dwords):
    """A request over a 4 KB boundary is malformed and gets no completion, so no test sends one."""
    return offset // PAGE != (offset + 4 * dwords - 1) // PAGE


# Two-DW reads start at every DW from the one before the message block to its last DW, whose
# neighbour 0x300 lies outside the block, and at every DW of the MSI-X region but its last.
TWO_DW_READS = [offset for offset in [MESSAGE_BLOCK[0] - 4] + REGION_DWORDS if not crosses_page(offset, 2)]
LISTED = ([REG_DB_STATUS, REG_DB_MASK, REG_PEER_DB_SET, REG_EVENT_VECTOR, REG_MSIX_PBA]
          + [REG_SPAD + 4 * number for number in range(SPADS)]
          + [REG_PEER_SPAD + 4 * number for number in range(SPADS)]
          + [entry_offset(vector, dword) for vector in range(MSIX_VECTORS) for dword in range(4)])


def hexes(values):
    return "[" + ", ".join(f"{value:#010x}" for value in values) + "]"


class PendingRead:
    """A BAR0 read queued on RX at once, so that it can follow the TLP queued before it back to back."""

    def __init__(self, side, offset, dwords):
        host = side.host
        address = host.bars[0] + offset
        tlp = host.memory_tlp(False, address)
        tlp.tag = host.allocate_tag()
        tlp.address = address
        tlp.length = dwords
        tlp.first_be, tlp.last_be = 0xF, 0xF if dwords > 1 else 0
        self.side = side
        self.offset = offset
        self.dwords = dwords
        self.tlp = tlp
        self.completion = None
        self.done = Event()
        side.env.scoreboard.wait_completion(side.name, tlp.requester_id, tlp.tag, self.deliver)
        host.send(tlp)

    def deliver(self, completion):
        self.completion = completion
        self.done.set()

    @property
    def what(self):
        return f"side {self.side.name} {self.dwords}-DW read at {self.offset:#06x}"

    @property
    def values(self):
        data = self.completion.data
        return [int.from_bytes(data[4 * n:4 * n + 4], "little") for n in range(len(data) // 4)]

    def expected(self):
        """The DWs the model predicts, with the bits it leaves open taken from the answer."""
        predicted = getattr(self.tlp, "predicted", None)
        if predicted is None:
            return None
        merged = apply_care(predicted, self.completion)
        return [int.from_bytes(merged.data[4 * n:4 * n + 4], "little") for n in range(len(merged.data) // 4)]

    def problem(self):
        """A mismatch against the model's prediction, or None."""
        if self.completion is None:
            return f"{self.what}: no completion"
        if self.completion.status != CplStatus.SC:
            return f"{self.what}: status {self.completion.status!r}"
        want = self.expected()
        if want is None:
            return f"{self.what}: the model predicted no completion"
        if self.values != want:
            return f"{self.what}: read {hexes(self.values)}, model {hexes(want)}"
        return None


async def answered(env, reads, what):
    await env.wait_for(lambda: all(read.done.is_set() for read in reads), READ_LIMIT, what)


async def sweep(env, side, plan, failures, checked):
    """Read (offset, dwords) of plan in order with a few reads outstanding, counted per side in checked."""
    for first in range(0, len(plan), READ_WINDOW):
        reads = [PendingRead(side, offset, dwords) for offset, dwords in plan[first:first + READ_WINDOW]]
        await answered(env, reads, f"side {side.name}: reads from {plan[first][0]:#x}")
        for read in reads:
            problem = read.problem()
            if problem:
                failures.append(problem)
            checked[side.name] += 1


def full_plan():
    return [(offset, 1) for offset in REGION_DWORDS] + [(offset, 2) for offset in TWO_DW_READS]


async def sweep_both(env, failures):
    """Both sides read every DW and every two-DW span of the two regions at once."""
    plan = full_plan()
    checked = {side.name: 0 for side in env.sides}
    await Combine(*(cocotb.start_soon(sweep(env, side, plan, failures, checked)) for side in env.sides))
    for side in env.sides:
        assert checked[side.name] == len(plan), f"side {side.name}: {checked[side.name]} of {len(plan)} reads checked"


def report(failures, what):
    shown = "\n  ".join(failures[:16])
    assert not failures, f"{what}: {len(failures)} read(s) differ from the model:\n  {shown}"


def model_value(side, offset):
    return side.state.bar0_read(offset)[0]


# 1: EVERY DW AT EVERY ALIGNMENT
@cocotb.test()
async def test_every_dw_one_and_two_dw_reads(dut):
    env = await start(dut, "every_dw_sandpiper")
    rng = env.rng

    # distinct values to every DW a local write reaches, including the RO and unlisted ones
    written = set()
    for side in env.sides:
        for offset in REGION_DWORDS:
            if is_peer_register(offset):
                continue
            value = rng.getrandbits(32)
            while value in written:
                value = rng.getrandbits(32)
            written.add(value)
            side.host.send(posted_write_tlp(side, offset, [value]))
    await settle(env)

    # doorbells from the peer set DB_STATUS, and the PBA bits of those DB_MASK leaves clear, because MSI-X
    # Enable is clear
    for near, far in pairs(env):
        unmasked = ~far.state.message.db_mask & MASK32
        near.host.send(posted_write_tlp(near, REG_PEER_DB_SET, [rng.getrandbits(32) | unmasked & -unmasked]))
    await settle(env)
    for side in env.sides:
        message = side.state.message
        assert message.db_status and message.pba, \
            f"side {side.name}: the model holds DB_STATUS {message.db_status:#x} and PBA {message.pba:#x}, so the " \
            f"sweep would not read either away from zero"

    failures = []
    await sweep_both(env, failures)
    await settle(env)
    report(failures, "one- and two-DW reads of the message block and the MSI-X region")
    env.check()


# 2: A WRITE AND THE READ RIGHT BEHIND IT
def back_to_back_targets():
    spads = [REG_SPAD, REG_SPAD + 4 * 9, REG_SPAD + 4 * (SPADS - 1)]
    entries = [entry_offset(vector, dword) for vector in (0, 17, MSIX_VECTORS - 1) for dword in range(4)]
    return [REG_DB_STATUS, REG_DB_MASK, REG_EVENT_VECTOR] + spads + entries


def changing_value(rng, side, offset, must=True):
    """A value whose write changes the DW at offset, as the model applies it. A DW that ignores writes gets
    any value unless must is set."""
    current = side.state.message
    for _ in range(64):
        value = rng.getrandbits(32)
        probe = copy.deepcopy(current)
        probe.write(offset, value)
        if probe.read(offset) != current.read(offset):
            return value
    assert not must, f"side {side.name}: no write changes the DW at {offset:#x} in the model"
    return value


def read_shapes(offset):
    """(first DW, DWs) of the reads that cover offset: the DW alone, and with the DW after and before it."""
    shapes = [(offset, 1)]
    for start in (offset, offset - 4):
        if not crosses_page(start, 2):
            shapes.append((start, 2))
    return shapes


async def rx_quiet(env, side):
    await env.wait_for(side.ctrl.rx_idle, READ_LIMIT, f"RX {side.name} idle")
    await env.cycles(4)


# A BAR0 write takes effect 6 cycles after RX takes its last beat in the message block and the MSI-X
# table, and no such time is given for a BAR0 read. The read must still return the written value,
# because a read never passes a posted write received before it, and the model applies the two in RX
# order.
async def write_then_read(env, side, values, offset, read_offset, read_dwords, failures, gap=0):
    """One write and a read behind it on the same RX, gap idle cycles apart. The read is queued with the write
    for no gap, and otherwise once the write's last beat is on the port, with RX paused for gap cycles. The
    cycles between the two are measured at the port, and a read that misses a gap of 0 fails the case."""
    await rx_quiet(env, side)
    covered = [read_offset + 4 * index for index in range(read_dwords)]
    before = [model_value(side, dword) for dword in covered]
    write = posted_write_tlp(side, offset, values)
    frame = side.host.send(write)
    source = side.ctrl.source
    if gap:
        await frame.tx_complete.wait()
        source.pause = True
    read = PendingRead(side, read_offset, read_dwords)
    if gap:
        await env.cycles(gap)
        source.pause = False
    await answered(env, [read], read.what)
    case = f"{len(values)}-DW write {hexes(values)} at {offset:#06x}, then {read.what}"

    written_end = getattr(write, "rx_end", None)
    read_start = getattr(read.tlp, "rx_cycle", None)
    if written_end is None or read_start is None:
        failures.append(f"{case}: RX cycles of the write ({written_end}) or the read ({read_start}) not seen")
        return None
    seen_gap = read_start - written_end - 1
    if gap == 0 and seen_gap != 0:
        failures.append(f"{case}: read header taken at cycle {read_start}, write's last beat at {written_end}, "
                        f"so the two were not back to back")
        return seen_gap
    problem = read.problem()
    if problem:
        stale = " (the value before the write)" if read.values == before else ""
        failures.append(f"{case}, {seen_gap} idle cycle(s) between: {problem}{stale}")
    return seen_gap


@cocotb.test()
async def test_write_then_read_back_to_back(dut):
    env = await start(dut, "back_to_back_kestrel", tx_pause=0, rx_gaps=0)
    rng = env.rng
    failures = []
    cases = 0
    for near, far in pairs(env):
        for offset in back_to_back_targets():
            for read_offset, read_dwords in read_shapes(offset):
                if offset == REG_DB_STATUS:
                    # bits to clear, rung by the peer and settled first
                    far.host.send(posted_write_tlp(far, REG_PEER_DB_SET, [MASK32]))
                    await settle(env)
                value = changing_value(rng, near, offset)
                await write_then_read(env, near, [value], offset, read_offset, read_dwords, failures)
                cases += 1

            # a two-DW write of the DW and the one after it, read back as written
            pair = offset + 4
            if offset != REG_DB_STATUS and not is_peer_register(pair) and not crosses_page(offset, 2):
                values = [changing_value(rng, near, offset), changing_value(rng, near, pair, must=False)]
                await write_then_read(env, near, values, offset, offset, 2, failures)
                cases += 1
    await settle(env)
    env.log.info("%d write and read pairs back to back", cases)
    report(failures, f"{cases} reads right behind a write")
    env.check()


GAP_TARGETS = [REG_SPAD, REG_DB_MASK, REG_EVENT_VECTOR] + [entry_offset(MSIX_VECTORS - 1, dword) for dword in range(4)]
GAPS = range(1, 9)


@cocotb.test()
async def test_write_then_read_after_idle_cycles(dut):
    env = await start(dut, "idle_gap_plover", tx_pause=0, rx_gaps=0)
    rng = env.rng
    failures = []
    gaps = set()
    for side in env.sides:
        for offset in GAP_TARGETS:
            for gap in GAPS:
                value = changing_value(rng, side, offset)
                gaps.add(await write_then_read(env, side, [value], offset, offset, 1, failures, gap))
    await settle(env)
    env.log.info("idle cycles between write and read seen: %s", sorted(gaps))
    report(failures, "reads a few cycles behind a write")
    assert gaps >= set(GAPS), f"idle cycles between write and read {sorted(gaps)}, wanted each of {list(GAPS)}"
    env.check()


# 3: RANDOM MIX ON BOTH SIDES
MIX_OPERATIONS = 700
MIX_OUTSTANDING = 24


def mix_offset(rng, dwords):
    """A DW in the two regions, a listed register more often than not."""
    while True:
        offset = rng.choice(LISTED) if rng.random() < 0.6 else rng.choice(REGION_DWORDS)
        if dwords == 1 or not crosses_page(offset, dwords):
            return offset


def covering_read(rng, offset):
    """A read of offset alone or with one of its neighbours."""
    return rng.choice(read_shapes(offset))


async def mix(env, side, reads):
    rng = env.rng
    host = side.host
    recent = [REG_SPAD]  # DWs written lately, which reads favour
    for _ in range(MIX_OPERATIONS):
        choice = rng.random()
        if choice < 0.45:
            dwords = 1 if choice < 0.35 else 2
            offset = mix_offset(rng, dwords)
            host.send(posted_write_tlp(side, offset, [rng.getrandbits(32) for _ in range(dwords)]))
            recent = (recent + [offset + 4 * index for index in range(dwords)])[-4:]
            if rng.random() < 0.3:
                # queued behind the write, so it follows at once unless RX pauses
                reads.append(PendingRead(side, *covering_read(rng, rng.choice(recent[-dwords:]))))
        elif choice < 0.50:
            if rng.random() < 0.5:
                bits = 1 << rng.randrange(32) | (rng.getrandbits(32) & rng.getrandbits(32))
                host.send(posted_write_tlp(side, REG_PEER_DB_SET, [bits]))
            else:
                host.send(posted_write_tlp(side, REG_PEER_SPAD + 4 * rng.randrange(SPADS), [rng.getrandbits(32)]))
        elif choice < 0.70:
            reads.append(PendingRead(side, *covering_read(rng, rng.choice(recent))))
        else:
            dwords = 1 if choice < 0.85 else 2
            reads.append(PendingRead(side, mix_offset(rng, dwords), dwords))
        if rng.random() < 0.3:
            await env.cycles(rng.randint(1, 12))
        while (sum(not read.done.is_set() for read in reads) >= MIX_OUTSTANDING
               or side.ctrl.source.count() > 8):
            await RisingEdge(env.dut.i_clk)


def reads_behind_writes(side):
    """Reads of the side whose header RX took in the cycle after the last beat of a write to a DW they cover."""
    count = 0
    log = [tlp for _, tlp in side.ctrl.rx_log if tlp is not None]
    for before, after in zip(log, log[1:]):
        if (before.fmt, before.type) not in MEMORY_WRITES or (after.fmt, after.type) not in MEMORY_READS:
            continue
        if after.rx_cycle != getattr(before, "rx_end", None) + 1:
            continue
        written = {before.address + 4 * index for index in range(before.length)}
        if written & {after.address + 4 * index for index in range(after.length)}:
            count += 1
    return count


@cocotb.test()
async def test_random_mix_both_sides(dut):
    env = await start(dut, "msg_mix_heron", tx_pause=0.3, rx_gaps=0.3)
    reads = {side.name: [] for side in env.sides}
    await Combine(*(cocotb.start_soon(mix(env, side, reads[side.name])) for side in env.sides))
    everything = reads["A"] + reads["B"]
    await answered(env, everything, "reads of the random mix")
    failures = [problem for problem in (read.problem() for read in everything) if problem]
    await settle(env)
    report(failures, f"random mix, {len(everything)} reads")
    for side in env.sides:
        behind = reads_behind_writes(side)
        env.log.info("side %s: %d reads right behind a write of a DW they cover", side.name, behind)
        assert behind, f"side {side.name}: no read of the mix came right behind a write of a DW it covers"

    # every DW once the peer writes have settled
    await sweep_both(env, failures)
    await settle(env)
    report(failures, "reads after the random mix")
    env.check()
