import functools

import cocotb
from cocotb.triggers import Combine
from cocotbext.pcie.core.tlp import CplStatus, TlpType
from cocotbext.pcie.core.utils import PcieId

from tb.env import Env
from tb.memory import Answer
from tb.model import (
    CAUSE_INVALID_SEGMENT, CAUSE_UNEXPECTED_CPL, CFG_DEVICE_CONTROL, DEVCTL_COR_REPORT, DEVSTS_COR, ERR_VALID,
    REG_CNT_MALFORMED, REG_CNT_SEG_DROP, REG_ERR_CAUSE, REG_ERR_HDR0, SEG_SHIFTS,
)
from tb.tlp_stream import TnbTlp, header_dwords

PAGE = 4096
READ_FORMS = {TlpType.MEM_READ, TlpType.MEM_READ_64}
WRITE_FORMS = {TlpType.MEM_WRITE, TlpType.MEM_WRITE_64}

# Segments per window: index -> base. A base below 4 GB gives pieces with 3 DW headers and a base above
# gives 4 DW headers, so each window has one of each.
SEGMENTS = {
    0: {2: 0x0000_0000_6A00_0000, 3: 0x0000_0042_0030_0000},
    1: {0: 0x0000_0000_0000_0000, 1: 0x0000_0030_0000_0000},
}
INVALID_SEGMENT = {0: 9, 1: 7}
PLACES = [(window, index) for window, table in SEGMENTS.items() for index in table]


def segment_base(side, window, index):
    return SEGMENTS[window][index] ^ (0x0100_0000 if side.name == "B" and window == 0 else 0)


def place_offset(place, offset):
    window, index = place
    return (index << SEG_SHIFTS[window]) + offset


ENVS = []


def with_context(test):
    """Add the first scoreboard errors to an assertion failure, which they often explain."""
    @functools.wraps(test)
    async def run(dut):
        try:
            await test(dut)
        except AssertionError as error:
            env = ENVS[-1] if ENVS else None
            if env is not None and env.scoreboard.errors and "scoreboard:" not in str(error):
                raise AssertionError(f"{error}{env.first_errors()}") from error
            raise
    return run


async def start(dut, seed, watchdog, mps=(256, 256), mrrs=(512, 512), ext_tag=(True, True), credits=None,
                tx_pause=0.3, rx_gaps=0.2):
    env = Env(dut, seed=seed, watchdog=watchdog)
    ENVS.append(env)
    env.backpressure(tx_pause=tx_pause, rx_gaps=rx_gaps)
    # limits set before the reset, because a limit may only grow afterwards
    for name, limits in (credits or {}).items():
        getattr(env, name.lower()).ctrl.set_credits(**limits)
    await env.reset()
    await env.enumerate(mps=mps, mrrs=mrrs, ext_tag=ext_tag)
    for side in env.sides:
        for window, table in SEGMENTS.items():
            for index in table:
                await env.program_segment(side, window, index, segment_base(side, window, index))
    await env.quiesce()
    return env


# TRAFFIC
def random_bytes(rng, size):
    return bytes(rng.getrandbits(8) for _ in range(size))


def random_span(rng, largest, smallest=1, pages=64):
    """(place, offset, size) of an access inside one of the first pages of a random segment."""
    place = rng.choice(PLACES)
    size = rng.randint(smallest, largest)
    start = rng.randrange(PAGE - size + 1)
    return place, rng.randrange(pages) * PAGE + start, size


def random_write_span(rng, max_payload, pages=64):
    """(place, offset, size) of a write whose DWs fit in max_payload bytes and one page."""
    place = rng.choice(PLACES)
    start = rng.randrange(PAGE)
    size = rng.randint(1, min(max_payload - start % 4, PAGE - start))
    return place, rng.randrange(pages) * PAGE + start, size


def boundaries(address, size, boundary):
    """How many parts a span of size bytes at address makes when cut at multiples of boundary."""
    return (address + size - 1) // boundary - address // boundary + 1


def read_attrs(rng):
    return {"ro": rng.random() < 0.3, "ns": rng.random() < 0.3, "ido": rng.random() < 0.3, "tc": rng.randrange(8)}


def memory_reads(side, mark=0):
    return [(cycle, tlp) for cycle, tlp in side.ctrl.tx_log[mark:] if tlp.fmt_type in READ_FORMS]


def memory_writes(side, mark=0):
    return [(cycle, tlp) for cycle, tlp in side.ctrl.tx_log[mark:]
            if not tlp.is_message() and tlp.fmt_type in WRITE_FORMS]


async def wait_reads(env, handles, limit, what="reads"):
    await env.wait_for(lambda: all(handle.finished for handle in handles), limit, f"answers to all {len(handles)} {what}")
    for handle in handles:
        await handle.wait()


def check_data(handles, expected, what):
    """Read data against bytes the test wrote itself."""
    failures = []
    for handle, data in zip(handles, expected):
        if handle.status != CplStatus.SC:
            failures.append(f"{what}: read at {handle.request.address:#x} answered with {handle.status!s}")
        elif bytes(handle.data) != bytes(data):
            first = next(index for index in range(len(data)) if handle.data[index:index + 1] != data[index:index + 1])
            failures.append(f"{what}: read at {handle.request.address:#x} of {len(data)} bytes differs from the "
                            f"written data at byte {first}")
    assert not failures, f"{len(failures)} read(s) with stale data: " + "; ".join(failures[:6])


async def finish(env, max_cycles=60_000):
    await env.quiesce(max_cycles)
    env.check()


# ERROR STATE
async def clear_error_state(side):
    await side.host.bar0_write(REG_ERR_CAUSE, [ERR_VALID])
    await side.host.bar0_write(REG_CNT_MALFORMED, [0, 0])
    await side.host.bar0_write(REG_CNT_SEG_DROP, [0, 0])
    await side.host.cfg_write(CFG_DEVICE_CONTROL, 0xF << 16, be=0x4)


async def read_error_log(side):
    cause, header0 = await side.host.bar0_read(REG_ERR_CAUSE, 2)
    header = [header0] + await side.host.bar0_read(REG_ERR_HDR0 + 4, 2) + await side.host.bar0_read(REG_ERR_HDR0 + 12)
    malformed, refused = await side.host.bar0_read(REG_CNT_MALFORMED, 2)
    seg_drop, unexpected = await side.host.bar0_read(REG_CNT_SEG_DROP, 2)
    counters = {"malformed": malformed, "refused": refused, "seg_drop": seg_drop, "unexpected": unexpected}
    return cause, header, counters


# BOTH DIRECTIONS, MIXED
@cocotb.test()
@with_context
async def test_reads_both_directions_with_writes_mixed(dut):
    """Random reads and writes from both hosts at once, far completions split at random sizes."""
    env = await start(dut, "mixed_reads_tamarind", watchdog=400_000)
    rng = env.rng
    for side in env.sides:
        side.mem.latency = (8, 80)
        side.mem.policy = lambda tlp: Answer(split=rng.choice((0, 64, 128, 256)))

    async def traffic(side):
        handles = []
        for _ in range(260):
            roll = rng.random()
            if roll < 0.4:
                place, offset, size = random_write_span(rng, 256)
                side.host.window_write(place[0], place_offset(place, offset), random_bytes(rng, size),
                                       ro=rng.random() < 0.3, tc=rng.randrange(8))
            else:
                place, offset, size = random_span(rng, PAGE if roll > 0.93 else 512)
                handles.append(side.host.window_read(place[0], place_offset(place, offset), size,
                                                     ep=rng.random() < 0.05, **read_attrs(rng)))
            if rng.random() < 0.3:
                await env.cycles(rng.randint(1, 40))
        await wait_reads(env, handles, 60_000, f"reads from {side.name}")
        return handles

    tasks = [cocotb.start_soon(traffic(side)) for side in env.sides]
    await Combine(*tasks)
    for side in env.sides:
        assert len(memory_reads(side.peer)) >= 150, f"TX {side.peer.name}: too few read pieces for the mix"
    await finish(env)


# SPLIT COMPLETIONS, MANY TAGS
@cocotb.test()
@with_context
async def test_split_completions_interleaved_many_tags(dut):
    """Many tags outstanding, every far completion 64 bytes, completions of different tags interleaved."""
    env = await start(dut, "interleave_marigold", watchdog=300_000)
    rng = env.rng
    for side in env.sides:
        side.mem.split = 64
        side.mem.shuffle = True
        side.mem.latency = (100, 400)

    handles = []
    for number in range(150):
        for side in env.sides:
            place, offset, size = random_span(rng, 512, smallest=256)
            handles.append(side.host.window_read(place[0], place_offset(place, offset), size, **read_attrs(rng)))
            if number % 3 == 0:
                place, offset, size = random_write_span(rng, 128)
                side.host.window_write(place[0], place_offset(place, offset), random_bytes(rng, size))
    await wait_reads(env, handles, 100_000)

    # cover point: completions of different requests really interleaved on each RX
    for side in env.sides:
        spans = sorted((request.sent[0][0], request.sent[-1][0]) for request in side.mem.requests if request.sent)
        overlaps = sum(1 for first, second in zip(spans, spans[1:]) if second[0] < first[1])
        env.log.info("RX %s: %d requests, %d overlapping in time, peak %d outstanding",
                     side.name, len(spans), overlaps, side.mem.peak)
        assert overlaps >= 20, f"RX {side.name}: only {overlaps} requests interleaved their completions"
        assert side.mem.peak > 32, f"RX {side.name}: at most {side.mem.peak} requests outstanding at once"
    await finish(env)


# SIZES AND ALIGNMENT
@cocotb.test()
@with_context
async def test_unaligned_512_byte_and_4kb_reads(dut):
    """512-byte reads at unaligned starts, whole 4 KB pages, and near-page reads with partial byte enables."""
    env = await start(dut, "unaligned_cobalt", watchdog=300_000)
    rng = env.rng
    for side in env.sides:
        side.mem.policy = lambda tlp: Answer(split=rng.choice((0, 64, 128, 256)))

    starts = (0x001, 0x002, 0x003, 0x03C, 0x041, 0x07F, 0x0C1, 0x1FF, 0x201, 0x2FE, 0x3FD, 0xDFF)
    for side in env.sides:
        handles = []
        for number, first in enumerate(starts):
            place = PLACES[number % len(PLACES)]
            # 10-bit tags, which the answers must carry back whole
            handles.append(side.host.window_read(place[0], place_offset(place, 0x1_0000 + first), 512,
                                                 tag=0x100 * (1 + number % 3) + number, **read_attrs(rng)))
        for number, place in enumerate(PLACES):
            handles.append(side.host.window_read(place[0], place_offset(place, 0x2_0000 + PAGE * number), PAGE))
            handles.append(side.host.window_read(place[0], place_offset(place, 0x3_0001 + PAGE * number), PAGE - 1))
            handles.append(side.host.window_read(place[0], place_offset(place, 0x4_0002 + PAGE * number), PAGE - 5))
        await wait_reads(env, handles, 60_000, f"reads from {side.name}")
        for handle in handles:
            assert handle.status == CplStatus.SC and len(handle.data) == handle.byte_count, \
                f"read at {handle.request.address:#x}: {handle.status!s}, {len(handle.data)} of {handle.byte_count} bytes"
    await finish(env)


@cocotb.test()
@with_context
async def test_every_size_1_to_64_dw_at_several_offsets(dut):
    """Every length from 1 to 64 DW at offsets around the boundaries, with trimmed byte enables."""
    env = await start(dut, "sizes_juniper", watchdog=400_000)
    rng = env.rng
    for side in env.sides:
        side.mem.policy = lambda tlp: Answer(split=rng.choice((0, 64, 128)))
    first_bes = (0xF, 0xE, 0xC, 0x8)
    last_bes = (0xF, 0x7, 0x3, 0x1)

    handles = []
    batch = 0
    for dwords in range(1, 65):
        size = 4 * dwords
        for number, offset in enumerate((0x000, 0x0FC, 0x1F0 - size // 2 & ~0x3, PAGE - size)):
            side = env.sides[(dwords + number) % 2]
            place = PLACES[(dwords + number) % len(PLACES)]
            address = side.host.bars[2 + 2 * place[0]] + place_offset(place, 0x2_0000 + offset)
            if dwords == 1:
                first_be, last_be = rng.choice((0xF, 0x1, 0x6, 0x8, 0xC)), 0
            else:
                first_be, last_be = first_bes[(dwords + number) % 4], last_bes[(dwords // 2 + number) % 4]
            tlp = side.host.read_tlp(address, length=dwords, first_be=first_be, last_be=last_be, **read_attrs(rng))
            handles.append(side.host.start_read(tlp))
            batch += 1
            if batch % 24 == 0:
                await wait_reads(env, handles, 20_000)

    # one-DW byte enable patterns, including the zero-length read and a non-contiguous pattern
    for number, first_be in enumerate(range(16)):
        side = env.sides[number % 2]
        address = side.host.bars[2] + place_offset(PLACES[0], 0x3_0000 + 0x40 * number + 4 * (number % 3))
        handles.append(side.host.start_read(side.host.read_tlp(address, length=1, first_be=first_be, last_be=0)))
    await wait_reads(env, handles, 20_000)
    await finish(env)


# FAR MAX_READ_REQUEST_SIZE AND NEAR MAX_PAYLOAD_SIZE
@cocotb.test()
@with_context
async def test_far_mrrs_128_256_and_512(dut):
    """Pieces split at multiples of side Y's Max_Read_Request_Size, for codes 128, 256, 512 and 4096."""
    env = await start(dut, "mrrs_basalt", watchdog=400_000)
    rng = env.rng
    for side in env.sides:
        side.mem.policy = lambda tlp: Answer(split=rng.choice((0, 64)))

    for mrrs, acts_as in ((128, 128), (256, 256), (512, 512), (4096, 512)):
        for side in env.sides:
            far = side.peer
            await env.device_control(far, mrrs=mrrs)
            await env.quiesce()
            mark = len(far.ctrl.tx_log)
            reads = [
                (0x0000, PAGE),  # whole page
                (0x1000 + 0x41, 512),  # unaligned 512 bytes
                (0x2000 + acts_as - 0x41, 300),  # across a piece boundary
                (0x3000 + acts_as - 4, 4),  # last DW before a boundary
                (0x4000 + acts_as - 3, 5),  # two DWs, one on each side of a boundary
                (0x5000 + 0x3, PAGE - 0x3 - 0x2),  # near-page, trimmed at both ends
            ]
            handles = []
            predicted = 0
            for number, (offset, size) in enumerate(reads):
                place = PLACES[number % len(PLACES)]
                handles.append(side.host.window_read(place[0], place_offset(place, 0x4_0000 + offset), size))
                # segment bases are aligned far above 4 KB, so the cuts fall as in the window offset
                predicted += boundaries(offset, size, acts_as)
            await wait_reads(env, handles, 20_000, f"MRRS {mrrs} reads from {side.name}")
            await env.quiesce()
            pieces = memory_reads(far, mark)
            assert len(pieces) == predicted, \
                f"MRRS {mrrs}: {len(pieces)} pieces on TX {far.name}, expected {predicted}"
            largest = max(tlp.length for _, tlp in pieces)
            assert largest * 4 <= acts_as, f"MRRS {mrrs}: a piece of {largest} DW on TX {far.name}"
    await finish(env)


@cocotb.test()
@with_context
async def test_near_mps_128_and_256(dut):
    """Answers split at multiples of side X's Max_Payload_Size, 128 and 256, and 256 for a larger code."""
    env = await start(dut, "near_mps_ember", watchdog=300_000)
    for mps, acts_as in ((128, 128), (256, 256), (512, 256)):
        for side in env.sides:
            await env.device_control(side, mps=mps)
            await env.quiesce()
            whole = side.host.window_read(0, place_offset(PLACES[0], 0x8000), PAGE)
            unaligned = side.host.window_read(1, place_offset(PLACES[3], 0x9000 + 0x45), 512)
            across = side.host.window_read(0, place_offset(PLACES[1], 0xA000 + 128 - 8), 200)
            await wait_reads(env, [whole, unaligned, across], 20_000, f"MPS {mps} reads from {side.name}")

            # completion counts from the boundaries alone
            want = {
                "whole page": PAGE // acts_as,
                "unaligned 512": len(range(0x45 // acts_as, (0x45 + 511) // acts_as + 1)),
                "200 across 128": len(range((128 - 8) // acts_as, (128 - 8 + 199) // acts_as + 1)),
            }
            for name, handle in zip(want, (whole, unaligned, across)):
                assert len(handle.completions) == want[name], \
                    f"MPS {mps}, {name} from {side.name}: {len(handle.completions)} completions, expected {want[name]}"
                lengths = [completion.length for completion in handle.completions]
                assert max(lengths) * 4 <= acts_as, f"MPS {mps}, {name}: completion lengths {lengths}"
    await finish(env)


# POSTED CREDIT AND ORDERING
@cocotb.test()
@with_context
async def test_reads_wait_behind_writes_with_zero_posted_credit(dut):
    """TX Y has no posted credit: writes from X wait, reads behind them must not pass, and all drain on return."""
    env = await start(dut, "posted_zero_sable", watchdog=200_000, credits={"A": {"ph": 0}, "B": {"ph": 0}})
    rng = env.rng
    for side in env.sides:
        far = side.peer
        read_mark = len(far.ctrl.tx_log)
        # a read received before the writes may go ahead of them
        early = side.host.window_read(1, place_offset(PLACES[2], 0x7000), 64)
        writes = []
        for number in range(8):
            data = random_bytes(rng, rng.randint(4, 256))
            offset = place_offset(PLACES[number % 4], 0x6000 + 0x200 * number)
            side.host.window_write(PLACES[number % 4][0], offset, data)
            writes.append((number % 4, offset, data))
        late = [side.host.window_read(PLACES[place][0], offset, len(data)) for place, offset, data in writes]
        others = [side.host.window_read(0, place_offset(PLACES[1], 0x9000 + 0x100 * number), 128)
                  for number in range(8)]

        await env.cycles(600)
        held = memory_writes(far, read_mark)
        assert not held, f"TX {far.name}: {held[0][1].summary()} left with no posted header credit"
        pieces = memory_reads(far, read_mark)
        assert len(pieces) <= 1, f"TX {far.name}: {len(pieces)} pieces left ahead of writes that wait for credit"
        assert not any(handle.finished for handle in late + others), \
            f"side {side.name}: a read received after the held writes was answered before they left"

        far.ctrl.set_credits(ph=32)
        await env.wait_for(lambda: len(memory_writes(far, read_mark)) == 8, 2_000,
                           f"8 writes draining on TX {far.name} once posted credit returned")
        await wait_reads(env, [early] + late + others, 20_000)
        check_data(late, [data for _, _, data in writes], f"reads behind writes from {side.name}")
    await finish(env)


@cocotb.test()
@with_context
async def test_reads_wait_behind_writes_after_arrival_numbers_wrap(dut):
    """300 writes per direction first, so ordering numbers have wrapped, then reads behind writes held by credit."""
    env = await start(dut, "wrapped_numbers_umber", watchdog=400_000)
    rng = env.rng
    for side in env.sides:
        for number in range(300):
            side.host.window_write(0, place_offset(PLACES[number % 2], 0x4_0000 + 0x40 * number),
                                   random_bytes(rng, rng.randint(4, 64)))
    await env.quiesce()

    for side in env.sides:
        far = side.peer
        mark = len(far.ctrl.tx_log)
        far.ctrl.hold_credits()
        far.ctrl.set_credits(ph=2)
        writes = []
        for number in range(10):
            data = random_bytes(rng, rng.randint(4, 128))
            offset = place_offset(PLACES[number % 4], 0x5000 + 0x200 * number)
            side.host.window_write(PLACES[number % 4][0], offset, data)
            writes.append((number % 4, offset, data))
        late = [side.host.window_read(PLACES[place][0], offset, len(data)) for place, offset, data in writes]

        await env.cycles(800)
        sent = memory_writes(far, mark)
        assert len(sent) == 2, f"TX {far.name}: {len(sent)} writes left with credit for 2"
        pieces = memory_reads(far, mark)
        assert not pieces, f"TX {far.name}: {pieces[0][1].summary()} left ahead of writes that wait for credit"

        far.ctrl.set_credits(ph=32)
        far.ctrl.release_credits()
        await wait_reads(env, late, 20_000)
        check_data(late, [data for _, _, data in writes], f"reads behind held writes from {side.name}")
    await finish(env)


@cocotb.test()
@with_context
async def test_writes_drain_with_far_np_credit_zero(dut):
    """Far NP credit held at zero in both directions: 40 reads then writes from each host, and the writes drain."""
    env = await start(dut, "np_zero_heron", watchdog=200_000, credits={"A": {"nph": 0}, "B": {"nph": 0}})
    rng = env.rng
    marks = {side.name: len(side.peer.ctrl.tx_log) for side in env.sides}
    handles = {side.name: [] for side in env.sides}
    for side in env.sides:
        for number in range(40):
            handles[side.name].append(side.host.window_read(1, place_offset(PLACES[2], 0x1_0000 + 0x80 * number), 128))
        for number in range(16):
            side.host.window_write(0, place_offset(PLACES[0], 0x2_0000 + 0x100 * number), random_bytes(rng, 96))

    await env.wait_for(lambda: all(len(memory_writes(side.peer, marks[side.name])) == 16 for side in env.sides),
                       3_000, "16 writes from each host passing 40 reads held by zero far NP credit")
    for side in env.sides:
        assert not memory_reads(side.peer, marks[side.name]), f"TX {side.peer.name}: a piece left with no NP credit"
        assert not any(handle.finished for handle in handles[side.name]), \
            f"side {side.name}: a read was answered with no far NP credit"
        env.log.info("side %s: writes drained with %d reads still waiting for a grant", side.name,
                     len(side.ctrl.pending_np))

    for side in env.sides:
        side.ctrl.set_credits(nph=32)
    for side in env.sides:
        await wait_reads(env, handles[side.name], 20_000, f"reads from {side.name}")
    await finish(env)


@cocotb.test()
@with_context
async def test_write_then_read_same_bytes(dut):
    """A read right behind a write of the same bytes returns the new data, also with far MPS 128."""
    env = await start(dut, "fresh_data_willow", watchdog=300_000)
    rng = env.rng
    for round_number, far_mps in enumerate((256, 128)):
        for side in env.sides:
            await env.device_control(side, mps=far_mps if side is env.b else 256)
        await env.quiesce()

        async def pairs(side):
            handles, written = [], []
            for number in range(60):
                place = PLACES[number % len(PLACES)]
                start = rng.randrange(0x400 - 4)
                size = rng.randint(1, min(side.state.max_payload - start % 4, 0x400 - start))
                offset = place_offset(place, 0x3_0000 + round_number * 0x2_0000 + 0x400 * number + start)
                data = random_bytes(rng, size)
                side.host.window_write(place[0], offset, data)
                handles.append(side.host.window_read(place[0], offset, size, ro=rng.random() < 0.5))
                written.append(data)
                if rng.random() < 0.2:
                    await env.cycles(rng.randint(1, 30))
            await wait_reads(env, handles, 30_000, f"reads from {side.name}")
            check_data(handles, written, f"far MPS {far_mps}, side {side.name}")

        await Combine(*[cocotb.start_soon(pairs(side)) for side in env.sides])
    await finish(env)


@cocotb.test()
@with_context
async def test_write_then_far_completion_on_one_rx_with_destination_credit_zero(dut):
    """A write and a completion back to back on RX Y, the write's destination without posted credit: the write first."""
    env = await start(dut, "finding3_larch", watchdog=200_000, credits={"A": {"ph": 0}, "B": {"ph": 0}})
    rng = env.rng
    # returns held, so posted credit stays at zero after each round's one write
    for side in env.sides:
        side.ctrl.hold_credits()
    for round_number, gaps in enumerate((0.0, 0.25)):
        for side in env.sides:
            far = side.peer
            far.ctrl.rx_gaps(gaps)
            far.mem.pause()
            requests = len(far.mem.requests)
            handle = side.host.window_read(0, place_offset(PLACES[0], 0x5_0000 + 0x40 * round_number), 4)
            await env.wait_for(lambda: len(far.mem.requests) > requests, 2_000, f"piece on TX {far.name}")
            # the completion is due, so it is queued in the cycle after the write
            await env.wait_for(lambda: far.mem.requests[-1].due <= env.cycle, 100, "far completion due")

            tx_mark = len(side.ctrl.tx_log)
            rx_mark = len(far.ctrl.rx_log)
            write = far.host.window_write(0, place_offset(PLACES[0], 0x6_0000 + 0x40 * round_number),
                                          random_bytes(rng, 4))
            far.mem.resume()
            await env.wait_for(lambda: len(far.ctrl.rx_log) >= rx_mark + 2, 2_000, f"write and completion on RX {far.name}")
            taken = far.ctrl.rx_log[rx_mark:]
            assert taken[0][1] is write and taken[1][1].is_completion(), \
                f"RX {far.name}: stimulus order {[tlp.summary() for _, tlp in taken[:2]]}"
            spacing = taken[1][0] - taken[0][0]
            env.log.info("RX %s: completion header %d cycles after the write header", far.name, spacing)
            if not gaps:
                assert spacing == 2, f"cover point missed: RX {far.name} took the completion {spacing} cycles " \
                                     f"after the header of a one-beat-payload write, not back to back"

            await env.cycles(400)
            out = side.ctrl.tx_log[tx_mark:]
            assert not out, f"TX {side.name}: {out[0][1].summary()} left while the write ahead of it had no credit"
            side.ctrl.set_credits(ph=1)
            await wait_reads(env, [handle], 2_000)
            kinds = [("write" if tlp.fmt_type in WRITE_FORMS else "answer" if tlp.is_completion() else "other")
                     for _, tlp in side.ctrl.tx_log[tx_mark:]]
            assert kinds[:2] == ["write", "answer"], f"TX {side.name}: {kinds[:4]}, the write must leave first"
    await finish(env)


@cocotb.test()
@with_context
async def test_split_write_then_read_same_256_bytes(dut):
    """Far MPS 128 and posted data credit for one half: a read of the written 256 bytes waits for the second half."""
    env = await start(dut, "case14_quill", watchdog=200_000, mps=(256, 128), credits={"A": {"pd": 8}, "B": {"pd": 8}})
    rng = env.rng
    for side in env.sides:
        side.ctrl.hold_credits()
    for side in (env.a, env.b):
        far = side.peer
        if side is env.b:
            await env.device_control(env.a, mps=128)
            await env.device_control(env.b, mps=256)
            await env.quiesce()
        mark = len(far.ctrl.tx_log)
        offset = place_offset(PLACES[1], 0x7_0100)
        data = random_bytes(rng, 256)
        side.host.window_write(PLACES[1][0], offset, data)
        handle = side.host.window_read(PLACES[1][0], offset, 256)

        await env.wait_for(lambda: len(memory_writes(far, mark)) >= 1, 1_000, f"first half on TX {far.name}")
        await env.cycles(400)
        out = [tlp for _, tlp in far.ctrl.tx_log[mark:]]
        assert len(out) == 1 and out[0].length == 32, \
            f"TX {far.name}: {[tlp.summary() for tlp in out]} with data credit for one half, expected the first half"

        far.ctrl.set_credits(pd=512)
        await wait_reads(env, [handle], 2_000)
        kinds = [tlp.fmt_type for _, tlp in far.ctrl.tx_log[mark:]]
        assert len(kinds) == 3 and kinds[1] in WRITE_FORMS and kinds[2] in READ_FORMS, \
            f"TX {far.name}: {[tlp.summary() for _, tlp in far.ctrl.tx_log[mark:]]}, expected both halves then the piece"
        check_data([handle], [data], f"split write from {side.name}")
    await finish(env)


@cocotb.test()
@with_context
async def test_relaxed_ordering_answer_passes_blocked_write(dut):
    """With TX X out of posted credit, an answer to a read with RO passes the write ahead of it and a plain one waits."""
    env = await start(dut, "relaxed_saffron", watchdog=200_000, credits={"A": {"ph": 0}, "B": {"ph": 0}})
    rng = env.rng
    for side in env.sides:
        side.ctrl.hold_credits()
    for side in env.sides:
        far = side.peer
        tx_mark = len(side.ctrl.tx_log)
        handles = []
        for number, relaxed in enumerate((True, False)):
            far.mem.pause()
            requests = len(far.mem.requests)
            handle = side.host.window_read(1, place_offset(PLACES[2], 0x8_0000 + 0x100 * number), 64, ro=relaxed)
            await env.wait_for(lambda: len(far.mem.requests) > requests, 2_000, f"piece on TX {far.name}")
            far.host.window_write(0, place_offset(PLACES[0], 0x8_0000 + 0x100 * number), random_bytes(rng, 32))
            far.mem.resume()
            await env.cycles(400)
            handles.append(handle)

            assert not memory_writes(side, tx_mark), f"TX {side.name}: a write left with no posted credit"
            if relaxed:
                assert handle.finished, f"TX {side.name}: the answer with Relaxed Ordering did not pass the blocked write"
            else:
                assert not handle.finished, f"TX {side.name}: the answer without Relaxed Ordering passed a blocked write"

        side.ctrl.set_credits(ph=2)
        await wait_reads(env, handles, 2_000)
        await env.quiesce()
        kinds = [("write" if tlp.fmt_type in WRITE_FORMS else "answer") for _, tlp in side.ctrl.tx_log[tx_mark:]]
        assert kinds == ["answer", "write", "write", "answer"], f"TX {side.name}: order {kinds}"
    await finish(env)


# UNEXPECTED COMPLETIONS
def unexpected_kinds():
    """(name, mutation) pairs: each turns a correct completion for a piece into one the bridge must drop."""

    def idle_tag(env, far, cpl):
        busy = env.model.tags[far.name]
        cpl.tag = next(tag for tag in range(31, 0, -1) if tag not in busy)

    def wrong_requester(env, far, cpl):
        requester = cpl.requester_id
        cpl.requester_id = PcieId(requester.bus, (requester.device + 1) % 32, requester.function)

    def wrong_lower_address(env, far, cpl):
        cpl.lower_address = (cpl.lower_address + 4) & 0x7F

    def wrong_byte_count(env, far, cpl):
        cpl.byte_count = cpl.byte_count - 4

    def success_without_data(env, far, cpl):
        cpl.fmt_type = TlpType.CPL
        cpl.length = 0
        cpl.data = bytearray()

    def locked(env, far, cpl):
        cpl.fmt_type = TlpType.CPL_LOCKED
        cpl.status = CplStatus.UR
        cpl.length = 0
        cpl.data = bytearray()

    def locked_with_data(env, far, cpl):
        cpl.fmt_type = TlpType.CPL_LOCKED_DATA

    def retry_status(env, far, cpl):
        cpl.fmt_type = TlpType.CPL
        cpl.status = CplStatus.CRS
        cpl.length = 0
        cpl.data = bytearray()

    def abort_with_data(env, far, cpl):
        cpl.status = CplStatus.CA

    return [
        ("idle tag", idle_tag), ("wrong Requester ID", wrong_requester), ("wrong Lower Address", wrong_lower_address),
        ("wrong Byte Count", wrong_byte_count), ("Cpl SC without data", success_without_data),
        ("CplLk", locked), ("CplDLk", locked_with_data), ("Cpl with CRS", retry_status),
        ("CplD with CA", abort_with_data),
    ]


@cocotb.test()
@with_context
async def test_unexpected_completions_dropped_logged_and_counted(dut):
    """Each kind of bad completion is dropped, logged with cause 9 and counted, and the read still completes."""
    env = await start(dut, "unexpected_thistle", watchdog=300_000)
    failures = []
    cases = [(name, mutate, False) for name, mutate in unexpected_kinds()]
    # the same checks in the middle of a piece, after its first completion was accepted
    cases += [("repeat of the first completion", None, True),
              ("wrong Lower Address mid-piece", unexpected_kinds()[2][1], True),
              ("wrong Byte Count mid-piece", unexpected_kinds()[3][1], True)]
    for number, (name, mutate, middle) in enumerate(cases):
        for turn, reporting in enumerate((True, False)):
            side = env.sides[(number + turn) % 2]
            far = side.peer
            label = f"{name}, read from {side.name}, reporting {'on' if reporting else 'off'}"
            env.log.info("case: %s", label)
            errors_before = len(env.scoreboard.errors)
            await clear_error_state(far)
            control = far.state.device_control & ~DEVCTL_COR_REPORT
            await far.host.cfg_write(CFG_DEVICE_CONTROL, control | (DEVCTL_COR_REPORT if reporting else 0), be=0x3)
            await env.quiesce()
            mark = len(far.ctrl.tx_log)

            requests = len(far.mem.requests)
            far.mem.plan(Answer(split=64, hold_after=1 if middle else 0))
            handle = side.host.window_read(0, place_offset(PLACES[number % 2], 0x9_0000 + 0x200 * number + 0x10), 200)
            await env.wait_for(lambda: len(far.mem.requests) > requests, 2_000, f"{label}: piece on TX {far.name}")
            request = far.mem.requests[-1]
            if middle:
                await env.wait_for(lambda: len(request.sent) == 1, 2_000, f"{label}: first completion")
                bad = TnbTlp(request.planned[1 if mutate else 0])
            else:
                bad = TnbTlp(request.planned[0])
            if mutate:
                mutate(env, far, bad)
            far.mem.inject(bad)
            far.mem.release(request)
            await wait_reads(env, [handle], 4_000, label)
            await env.quiesce()

            if handle.status != CplStatus.SC or len(handle.data) != 200:
                failures.append(f"{label}: read answered {handle.status!s} with {len(handle.data)} bytes")
            cause, header, counters = await read_error_log(far)
            want_header = (header_dwords(bad) + [0])[:4]
            if cause != ERR_VALID | CAUSE_UNEXPECTED_CPL:
                failures.append(f"{label}: ERR_CAUSE on {far.name} {cause:#x}")
            elif header != want_header:
                failures.append(f"{label}: ERR_HDR {[hex(word) for word in header]}, expected "
                                f"{[hex(word) for word in want_header]}")
            if counters != {"malformed": 0, "refused": 0, "seg_drop": 0, "unexpected": 1}:
                failures.append(f"{label}: counters on {far.name} {counters}")
            status = await far.host.cfg_read(CFG_DEVICE_CONTROL)
            if status >> 16 & 0xF != DEVSTS_COR:
                failures.append(f"{label}: Device Status {status >> 16 & 0xF:#x} on {far.name}")
            messages = [tlp.message_code for _, tlp in far.ctrl.tx_log[mark:] if tlp.is_message()]
            if messages != ([0x30] if reporting else []):
                failures.append(f"{label}: messages {messages} on TX {far.name}")
            failures += [f"{label}: scoreboard: {text}" for text in env.scoreboard.errors[errors_before:]]
    assert not failures, f"{len(failures)} failure(s):\n  " + "\n  ".join(failures)
    await finish(env)


# FAR ERRORS AND POISON
@cocotb.test()
@with_context
async def test_poisoned_completion_sets_ep_on_every_answer(dut):
    """One poisoned far completion gives EP on every completion of the read's answer, and only of that read."""
    env = await start(dut, "poison_nettle", watchdog=200_000)
    for side in env.sides:
        far = side.peer
        far.mem.plan(Answer(split=0))
        far.mem.plan(Answer(split=0))
        far.mem.plan(Answer(split=64, poison={1}))  # the third piece's second completion
        far.mem.plan(Answer(), 5)
        whole = side.host.window_read(0, place_offset(PLACES[1], 0xA_0000), PAGE)
        await wait_reads(env, [whole], 8_000)
        far.mem.plan(Answer(poison=True))
        single = side.host.window_read(1, place_offset(PLACES[3], 0xB_0000 + 0x80), 300)
        clean = side.host.window_read(1, place_offset(PLACES[3], 0xC_0000 + 0x80), 300)
        await wait_reads(env, [single, clean], 4_000)
        assert len(whole.completions) == PAGE // 256 and all(whole.poisoned), \
            f"side {side.name}: 4 KB answer EP bits {whole.poisoned}"
        assert all(single.poisoned), f"side {side.name}: one-piece answer EP bits {single.poisoned}"
        assert not any(clean.poisoned), f"side {side.name}: EP on the answer to a clean read {clean.poisoned}"
    await finish(env)


@cocotb.test()
@with_context
async def test_far_ur_and_ca_answered_as_one_cpl(dut):
    """A far UR or CA ends the read with one Cpl, unsent pieces are not sent and every tag is usable afterwards."""
    env = await start(dut, "far_error_garnet", watchdog=300_000, mrrs=(128, 128),
                      credits={"A": {"nph": 2}, "B": {"nph": 2}})
    for side in env.sides:
        far = side.peer
        far.mem.latency = 8

        far.mem.plan(Answer(status=CplStatus.UR))
        one_ur = side.host.window_read(0, place_offset(PLACES[0], 0xD_0000 + 0x24), 64)
        await wait_reads(env, [one_ur], 4_000)
        far.mem.plan(Answer(split=64, status=CplStatus.CA, status_after=1))
        one_ca = side.host.window_read(0, place_offset(PLACES[0], 0xD_1000), 128)
        await wait_reads(env, [one_ca], 4_000)

        # 4 KB in 32 pieces with the first answered UR, first with the far NP credit letting pieces out
        # slowly, then with credit for all of them
        first_ur = []
        for slow in (True, False):
            if not slow:
                far.ctrl.set_credits(nph=64)
            mark = len(far.ctrl.tx_log)
            requests = len(far.mem.requests)
            far.mem.plan(Answer(status=CplStatus.UR))
            handle = side.host.window_read(1, place_offset(PLACES[2], 0xE_0000 + 0x1000 * slow), PAGE)
            await wait_reads(env, [handle], 8_000)
            await env.quiesce()
            first_ur.append(handle)
            pieces = memory_reads(far, mark)
            error = far.mem.requests[requests].sent[0][1]
            taken = next(cycle for cycle, tlp in far.ctrl.rx_log if tlp is error)
            after = [tlp for _, tlp in pieces if tlp.offered > taken]
            env.log.info("side %s: %d of 32 pieces sent for a read whose first piece got UR, %d offered after the UR "
                         "was taken on RX %s", side.name, len(pieces), len(after), far.name)
            # The four-cycle limit on pieces sent after the error is set where egr Y chooses a piece, which
            # the ports do not show, so the count after the UR is only logged.
            assert len(pieces) < 32, f"TX {far.name}: all 32 pieces sent after the first one was answered UR"

        # a CA on the fourth of eight pieces, and a UR from a piece with data already in
        far.mem.plan(Answer(), 3)
        far.mem.plan(Answer(status=CplStatus.CA))
        middle_ca = side.host.window_read(1, place_offset(PLACES[3], 0xF_0000 + 0x8), 1024)
        await wait_reads(env, [middle_ca], 8_000)

        for handle, status, what in ((one_ur, CplStatus.UR, "one-piece UR"), (one_ca, CplStatus.CA, "CA after data"),
                                     (first_ur[0], CplStatus.UR, "UR on the first of 32 slow pieces"),
                                     (first_ur[1], CplStatus.UR, "UR on the first of 32 pieces"),
                                     (middle_ca, CplStatus.CA, "CA on the fourth piece")):
            kinds = [(completion.fmt_type.name, completion.status.name) for completion in handle.completions]
            assert kinds == [("CPL", status.name)], f"side {side.name}, {what}: answer {kinds}"
            cpl = handle.completions[0]
            assert cpl.byte_count == handle.byte_count and cpl.length == 0 \
                and cpl.lower_address == handle.first_byte & 0x7F, f"side {side.name}, {what}: {cpl.summary()}"

        # every tag is usable afterwards
        await env.quiesce()
        later = [side.host.window_read(0, place_offset(PLACES[1], 0xE_8000 + 0x80 * number), 128)
                 for number in range(40)]
        await wait_reads(env, later, 10_000)
        assert all(handle.status == CplStatus.SC for handle in later), f"side {side.name}: reads after the errors failed"
    await finish(env)


# TAGS
@cocotb.test()
@with_context
async def test_extended_tag_off_uses_tags_0_to_31(dut):
    """Side Y with Extended Tag Field Enable clear: 48 reads outstanding use only tags 0 to 31, then all 128."""
    env = await start(dut, "short_tags_lichen", watchdog=200_000, ext_tag=(False, False))
    for side in env.sides:
        side.mem.latency = 600
    for extended in (False, True):
        if extended:
            for side in env.sides:
                await env.device_control(side, ext_tag=True)
            await env.quiesce()
        marks = {side.name: len(side.peer.ctrl.tx_log) for side in env.sides}
        handles = {side.name: [] for side in env.sides}
        for side in env.sides:
            side.peer.mem.peak = 0
            for number in range(48):
                handles[side.name].append(side.host.window_read(0, place_offset(PLACES[0], 0x6_0000 + 0x40 * number), 64))
        for side in env.sides:
            await env.wait_for(lambda: len(memory_reads(side.peer, marks[side.name])) >= 32, 2_000,
                               f"32 pieces on TX {side.peer.name}")
            unanswered = sum(not handle.finished for handle in handles[side.name])
            assert unanswered > 32, f"side {side.name}: only {unanswered} reads outstanding"
        for side in env.sides:
            await wait_reads(env, handles[side.name], 10_000)
            far = side.peer
            tags = {tlp.tag for _, tlp in memory_reads(far, marks[side.name])}
            if extended:
                assert far.mem.peak == 48, f"TX {far.name}: peak {far.mem.peak} outstanding with 128 tags, expected 48"
            else:
                assert max(tags) < 32, f"TX {far.name}: tags {sorted(tags)} with Extended Tag off"
                assert far.mem.peak == 32, f"TX {far.name}: peak {far.mem.peak} outstanding with 32 tags"
    await finish(env)


@cocotb.test()
@with_context
async def test_128_reads_outstanding(dut):
    """160 reads of 512 bytes from each host against a slow far side: exactly 128 pieces outstanding per direction."""
    env = await start(dut, "full_tags_obsidian", watchdog=300_000)
    for side in env.sides:
        side.mem.latency = 2_000
    handles = []
    for number in range(160):
        for side in env.sides:
            place = PLACES[number % len(PLACES)]
            handles.append(side.host.window_read(place[0], place_offset(place, 0x8_0000 + 0x200 * number), 512))
    await wait_reads(env, handles, 30_000)
    for side in env.sides:
        assert side.mem.peak == 128, f"RX {side.name}: peak {side.mem.peak} requests outstanding, expected 128"
    await finish(env)


# TRANSLATION MISSES
@cocotb.test()
@with_context
async def test_invalid_segment_then_read(dut):
    """A read and a write to an invalid segment, each followed by a good read: UR or drop, then data."""
    env = await start(dut, "finding2_pumice", watchdog=200_000)
    rng = env.rng
    for side in env.sides:
        await clear_error_state(side)
        invalid = place_offset((1, INVALID_SEGMENT[1]), 0x100)
        refused = side.host.window_read(1, invalid, 16)
        after_read = side.host.window_read(0, place_offset(PLACES[0], 0x2_0000), 16)
        side.host.window_write(0, place_offset((0, INVALID_SEGMENT[0]), 0x200), random_bytes(rng, 64))
        after_write = side.host.window_read(0, place_offset(PLACES[1], 0x2_0000), 256)
        await wait_reads(env, [refused, after_read, after_write], 4_000)
        assert refused.status == CplStatus.UR, f"side {side.name}: read of an invalid segment answered {refused.status!s}"
        for handle in (after_read, after_write):
            assert handle.status == CplStatus.SC and len(handle.data) == handle.byte_count, \
                f"side {side.name}: read after a miss answered {handle.status!s}"
        cause, _, counters = await read_error_log(side)
        assert cause == ERR_VALID | CAUSE_INVALID_SEGMENT, f"side {side.name}: ERR_CAUSE {cause:#x}"
        assert counters["refused"] == 1 and counters["seg_drop"] == 1, f"side {side.name}: counters {counters}"
    await finish(env)
