import cocotb
from cocotb.triggers import Combine, RisingEdge

from tb.env import Env
from tb.model import CFG_MSIX_CAP, EVENT_LINK_DOWN, MASK32, MEMORY_WRITES, REG_CONT_DROPPED, SEG_SHIFTS
from tb.msg_model import (
    CAP_ENABLE_BIT, CAP_FUNCTION_MASK_BIT, DB_MASK_RESET, ENTRY_CONTROL, ENTRY_DATA, EVENT_VECTOR_RESET,
    MSIX_VECTORS, REG_DB_MASK, REG_DB_STATUS, REG_EVENT_VECTOR, REG_MSIX_PBA, REG_PEER_DB_SET, REG_PEER_SPAD,
    REG_SPAD, SETTLE_CYCLES, SPADS, VECTOR_MASKED, entry_offset,
)

# Data segments of window 0 (below 4 GB) and window 1 (above), per source side. Far
# addresses stay clear of the MSI-X addresses below.
DATA_SEGMENTS = {
    "A": {0: (0, 0x0000_0000_4000_0000), 1: (0, 0x0000_0100_0000_0000)},
    "B": {0: (0, 0x0000_0000_5000_0000), 1: (0, 0x0000_0200_0000_0000)},
}
MSIX_LOW = 0xFEE0_0000
MSIX_HIGH = 0x0000_00AB_CDE0_0000
INTERRUPT_LIMIT = 4_000  # cycles from a doorbell to its MSI-X write under backpressure and credit stalls


# SETUP
async def start(dut, seed, watchdog=600_000, tx_pause=0.3, rx_gaps=0.2):
    env = Env(dut, seed=seed, watchdog=watchdog)
    env.backpressure(tx_pause=tx_pause, rx_gaps=rx_gaps)
    await env.reset()
    await env.enumerate()
    for side in env.sides:
        for window, (index, base) in DATA_SEGMENTS[side.name].items():
            await env.program_segment(side, window, index, base)
    return env


def far_address(side, window, offset):
    """Far address that a write of side's host through window at offset reaches."""
    index, base = DATA_SEGMENTS[side.name][window]
    return base + offset - (index << SEG_SHIFTS[window])


def data_write(env, side, window, offset, data):
    side.host.window_write(window, offset, data)
    start = far_address(side, window, offset)
    return {start + number: value for number, value in enumerate(data)}


def random_data_writes(env, side, region, count):
    """count window writes of 1 to 256 bytes inside a 4 KB region; returns the bytes they leave."""
    rng = env.rng
    written = {}
    for _ in range(count):
        window = rng.randrange(2)
        lead = rng.randrange(4)
        size = rng.randint(1, 256 - lead)
        start = region * 4096 + rng.randrange(0, 4096 - 256, 4) + lead
        written.update(data_write(env, side, window, start, rng.randbytes(size)))
    return written


def missing_bytes(memory, written):
    """Addresses whose byte has not reached the far memory yet."""
    return sorted(address for address, value in written.items() if memory.data.get(address) != value)


class Vectors:
    """MSI-X entries a test programmed on one side, to recognise that side's MSI-X writes on TX."""

    def __init__(self, side):
        self.side = side
        self.entries = {}  # vector -> (address, data)

    async def program(self, vector, masked=False, address=None, data=None):
        rng = self.side.env.rng
        if address is None:
            region = MSIX_HIGH if vector % 3 == 0 else MSIX_LOW
            address = region + 0x40 * vector + (0x10000 if self.side.name == "B" else 0)
        data = rng.getrandbits(32) if data is None else data
        self.entries[vector] = (address, data)
        host = self.side.host
        await host.bar0_write(entry_offset(vector), [address & MASK32, address >> 32])
        await host.bar0_write(entry_offset(vector, ENTRY_DATA), [data, VECTOR_MASKED if masked else 0])

    async def mask(self, vector, masked):
        await self.side.host.bar0_write(entry_offset(vector, ENTRY_CONTROL), [VECTOR_MASKED if masked else 0])

    def vector_of(self, tlp):
        if (tlp.fmt, tlp.type) not in MEMORY_WRITES or tlp.length != 1:
            return None
        for vector, (address, data) in self.entries.items():
            if tlp.address == address and bytes(tlp.data[:4]) == data.to_bytes(4, "little"):
                return vector
        return None

    def seen(self, since=0):
        """Vectors of the MSI-X writes on TX since the given TX log position, in order."""
        found = []
        for _, tlp in self.side.ctrl.tx_log[since:]:
            if tlp is None:
                continue
            vector = self.vector_of(tlp)
            if vector is not None:
                found.append(vector)
        return found

    def mark(self):
        return len(self.side.ctrl.tx_log)


async def msix_control(side, enable=True, function_mask=False):
    value = (CAP_ENABLE_BIT if enable else 0) | (CAP_FUNCTION_MASK_BIT if function_mask else 0)
    await side.host.cfg_write(CFG_MSIX_CAP, value, be=0x8)


async def enable_doorbells(side, vectors, numbers, db_mask=0):
    for vector in numbers:
        await vectors.program(vector)
    await side.host.bar0_write(REG_DB_MASK, [db_mask])
    await msix_control(side)


async def ring(side, bits):
    await side.host.bar0_write(REG_PEER_DB_SET, [bits])


async def read(side, offset, dwords=1):
    values = await side.host.bar0_read(offset, dwords)
    assert len(values) == dwords, f"side {side.name}: read of {dwords} DW at {offset:#x} gave {len(values)} DW"
    return values if dwords > 1 else values[0]


async def settle(env):
    """Wait until the streams are quiet and every peer write has had time to reach its registers."""
    await env.quiesce()
    await env.wait_for(env.model.msg.settled, 4 * SETTLE_CYCLES, "peer writes applied")
    await env.cycles(SETTLE_CYCLES)


async def expect_vectors(env, vectors, since, want, what):
    """Wait for exactly the MSI-X writes want on TX, in this order, and no other."""
    await env.wait_for(lambda: len(vectors.seen(since)) >= len(want), INTERRUPT_LIMIT,
                       f"{what}: MSI-X writes {want} on TX {vectors.side.name}")
    await settle(env)
    seen = vectors.seen(since)
    assert seen == want, f"{what}: TX {vectors.side.name} MSI-X writes {seen}, expected {want}{env.first_errors()}"


async def expect_quiet(env, vectors, since, what):
    await settle(env)
    await env.cycles(200)
    seen = vectors.seen(since)
    assert not seen, f"{what}: TX {vectors.side.name} MSI-X writes {seen}, expected none{env.first_errors()}"


def posted_write_tlp(side, offset, values, first_be=0xF, last_be=None):
    """A BAR0 write TLP, sent without waiting so that writes can go back to back."""
    host = side.host
    address = host.bars[0] + offset
    tlp = host.memory_tlp(True, address)
    tlp.address = address
    tlp.data = bytearray(b"".join((value & MASK32).to_bytes(4, "little") for value in values))
    tlp.length = len(values)
    tlp.first_be = first_be
    tlp.last_be = last_be if last_be is not None else (0xF if len(values) > 1 else 0)
    return tlp


def pairs(env):
    return ((env.a, env.b), (env.b, env.a))


def finish(env):
    env.check()


# 3a: ORDER AGAINST DATA
@cocotb.test()
async def test_msix_never_passes_doorbell_data_both_directions(dut):
    env = await start(dut, "doorbell_race_saffron", tx_pause=0.4)
    rng = env.rng
    rounds = 96
    batch = 8
    failures = []
    vectors = {}
    for near, far in pairs(env):
        vectors[far.name] = Vectors(far)
        await enable_doorbells(far, vectors[far.name], range(MSIX_VECTORS))
    await settle(env)
    for side in env.sides:
        side.ctrl.set_credits(infinite=["cplh", "cpld"], ph=4, pd=48)

    # data each vector's current round must find in far memory when its MSI-X write leaves
    owed = {"A": {}, "B": {}}
    fired = {"A": 0, "B": 0}

    def on_msix(name, msix, cycle):
        vector = msix.vector
        written = owed[name].pop(vector, None)
        if written is None:
            failures.append(f"TX {name} cycle {cycle}: MSI-X for vector {vector} with no doorbell owed")
            return
        missing = missing_bytes(env.sides[0 if name == "A" else 1].mem, written)
        if missing:
            failures.append(f"TX {name} cycle {cycle}: MSI-X for vector {vector} before {len(missing)} byte(s) "
                            f"written ahead of its doorbell, first at {missing[0]:#x}")
        fired[name] += 1

    env.model.msg.listeners.append(on_msix)
    running = True

    async def stall_credits(side):
        while running:
            await env.cycles(rng.randint(20, 200))
            side.ctrl.hold_credits()
            await env.cycles(rng.randint(20, 400))
            side.ctrl.release_credits()

    stallers = [cocotb.start_soon(stall_credits(side)) for side in env.sides]

    async def direction(near, far):
        view = vectors[far.name]
        for first in range(0, rounds, batch):
            bits = [(first + number) % MSIX_VECTORS for number in range(batch)]
            mark = view.mark()
            for number, bit in enumerate(bits):
                written = random_data_writes(env, near, (first + number) % 64, rng.randint(1, 5))
                owed[far.name][bit] = written
                await ring(near, 1 << bit)
            await env.wait_for(lambda: len(view.seen(mark)) >= batch, 4 * INTERRUPT_LIMIT,
                               f"MSI-X writes of rounds {first} to {first + batch - 1} toward {far.name}")
            # clear the bits on the far side before they come round again
            await far.host.bar0_write(REG_DB_STATUS, [sum(1 << bit for bit in bits)])

    await Combine(*(cocotb.start_soon(direction(near, far)) for near, far in pairs(env)))
    running = False
    for task in stallers:
        await task
    for side in env.sides:
        side.ctrl.release_credits()
    await settle(env)

    assert not failures, "\n".join(failures[:10])
    assert fired == {"A": rounds, "B": rounds}, f"MSI-X writes matched per TX: {fired}, expected {rounds} each"
    for near, far in pairs(env):
        assert await read(far, REG_DB_STATUS) == 0, f"side {far.name}: DB_STATUS not clear after the last round"
    finish(env)


# 3b: MASKS AND THE PBA
@cocotb.test()
async def test_msix_masks_pba_and_doorbell_mask(dut):
    env = await start(dut, "masks_heron")
    for near, far in pairs(env):
        view = Vectors(far)
        for vector in (3, 5, 6, 7, 8, 9, 11, 20):
            await view.program(vector)
        await far.host.bar0_write(REG_DB_MASK, [0])
        await msix_control(far)
        await settle(env)
        what = f"{near.name}->{far.name}"

        # entry Mask: PBA bit set, fires on unmask
        await view.mask(5, True)
        mark = view.mark()
        await ring(near, 1 << 5)
        await expect_quiet(env, view, mark, f"{what} vector 5 masked")
        assert await read(far, REG_MSIX_PBA) == 1 << 5, f"{what}: PBA after a masked vector"
        assert await read(far, REG_DB_STATUS) == 1 << 5, f"{what}: DB_STATUS after a masked vector"
        await view.mask(5, False)
        await expect_vectors(env, view, mark, [5], f"{what} vector 5 unmasked")
        assert await read(far, REG_MSIX_PBA) == 0, f"{what}: PBA after unmask"

        # Function Mask
        await msix_control(far, function_mask=True)
        mark = view.mark()
        await ring(near, 1 << 6)
        await expect_quiet(env, view, mark, f"{what} Function Mask set")
        assert await read(far, REG_MSIX_PBA) == 1 << 6, f"{what}: PBA under Function Mask"
        await msix_control(far)
        await expect_vectors(env, view, mark, [6], f"{what} Function Mask cleared")
        assert await read(far, REG_MSIX_PBA) == 0

        # MSI-X Enable
        await msix_control(far, enable=False)
        mark = view.mark()
        await ring(near, 1 << 7)
        await expect_quiet(env, view, mark, f"{what} MSI-X Enable clear")
        assert await read(far, REG_MSIX_PBA) == 1 << 7, f"{what}: PBA with MSI-X disabled"
        await msix_control(far)
        await expect_vectors(env, view, mark, [7], f"{what} MSI-X Enable set")

        # raised again while pending in the PBA: sent once
        await view.mask(8, True)
        mark = view.mark()
        await ring(near, 1 << 8)
        await settle(env)
        await far.host.bar0_write(REG_DB_STATUS, [1 << 8])
        await settle(env)
        await ring(near, 1 << 8)
        await expect_quiet(env, view, mark, f"{what} vector 8 raised twice while masked")
        assert await read(far, REG_MSIX_PBA) == 1 << 8
        await view.mask(8, False)
        await expect_vectors(env, view, mark, [8], f"{what} vector 8 unmasked")

        # DB_MASK stops the interrupt only, and unmasking later raises nothing
        await far.host.bar0_write(REG_DB_MASK, [1 << 9])
        mark = view.mark()
        await ring(near, 1 << 9)
        await expect_quiet(env, view, mark, f"{what} doorbell 9 masked")
        assert await read(far, REG_DB_STATUS) == 1 << 5 | 1 << 6 | 1 << 7 | 1 << 8 | 1 << 9
        assert await read(far, REG_MSIX_PBA) == 0, f"{what}: PBA set by a doorbell that DB_MASK masks"
        await far.host.bar0_write(REG_DB_MASK, [0])
        await expect_quiet(env, view, mark, f"{what} doorbell 9 unmasked")

        # several bits in one write, lowest first
        mark = view.mark()
        await ring(near, 1 << 20 | 1 << 3 | 1 << 11)
        await expect_vectors(env, view, mark, [3, 11, 20], f"{what} three doorbells in one write")

        # bits already set raise nothing
        mark = view.mark()
        await ring(near, 1 << 3 | 1 << 9 | 1 << 20)
        await expect_quiet(env, view, mark, f"{what} doorbells already set")
        status = await read(far, REG_DB_STATUS)
        assert status == 1 << 3 | 1 << 5 | 1 << 6 | 1 << 7 | 1 << 8 | 1 << 9 | 1 << 11 | 1 << 20, \
            f"{what}: DB_STATUS {status:#010x}"
        assert await read(near, REG_DB_STATUS) == 0, f"{what}: the ringing side's own doorbells changed"
        await far.host.bar0_write(REG_DB_STATUS, [MASK32])
        await settle(env)
    finish(env)


# 3c: DB_STATUS AND SCRATCHPADS
@cocotb.test()
async def test_db_status_clear_and_peer_set_meeting_clear(dut):
    env = await start(dut, "clear_meets_set_walnut")
    rng = env.rng
    for near, far in pairs(env):
        view = Vectors(far)
        await enable_doorbells(far, view, (0, 1, 2, 3, 12, 13, 14, 15, 28, 29, 30, 31))
        await settle(env)
        what = f"{near.name}->{far.name}"

        # write 1 to clear
        bits = 0xF000_F00F
        mark = view.mark()
        await ring(near, bits)
        await expect_vectors(env, view, mark, [0, 1, 2, 3, 12, 13, 14, 15, 28, 29, 30, 31], f"{what} twelve doorbells")
        assert await read(far, REG_DB_STATUS) == bits
        await far.host.bar0_write(REG_DB_STATUS, [0])
        assert await read(far, REG_DB_STATUS) == bits, f"{what}: a write of 0 cleared doorbells"
        await far.host.bar0_write(REG_DB_STATUS, [0x0000_0003 | 0x0F00_0000])
        assert await read(far, REG_DB_STATUS) == bits & ~0x3, f"{what}: write 1 to clear of bits 1:0"
        await far.host.bar0_write(REG_DB_STATUS, [MASK32])
        assert await read(far, REG_DB_STATUS) == 0

        # a stream of local clears of bit 12 while the peer sets it again and again: no set is lost
        sets = 24
        clearing = True
        far.ctrl.rx_gaps(0)

        async def clear_stream():
            while clearing:
                if far.ctrl.source.count() < 4:
                    far.host.send(posted_write_tlp(far, REG_DB_STATUS, [1 << 12]))
                await RisingEdge(dut.i_clk)

        clearer = cocotb.start_soon(clear_stream())
        mark = view.mark()
        for number in range(sets):
            await ring(near, 1 << 12)
            await env.wait_for(lambda: len(view.seen(mark)) > number, INTERRUPT_LIMIT,
                               f"{what}: MSI-X for set {number + 1} of bit 12 during local clears")
            await env.cycles(rng.randint(0, 40))
        await env.cycles(100)
        clearing = False
        await clearer
        far.ctrl.rx_gaps(0.2)
        await settle(env)
        seen = view.seen(mark)
        assert seen == [12] * sets, f"{what}: {len(seen)} MSI-X writes for {sets} peer sets: {seen}"
        assert await read(far, REG_DB_STATUS) == 0, f"{what}: bit 12 set after the last local clear"
        mark = view.mark()
        await ring(near, 1 << 12)
        await expect_vectors(env, view, mark, [12], f"{what} set after the clears")
        assert await read(far, REG_DB_STATUS) == 1 << 12
        await far.host.bar0_write(REG_DB_STATUS, [1 << 12])
    await settle(env)
    finish(env)


@cocotb.test()
async def test_scratchpads_local_and_peer_behind_data(dut):
    env = await start(dut, "scratchpad_lichen")
    rng = env.rng

    # local read and write, one and two DWs
    shadow = {side.name: [0] * SPADS for side in env.sides}
    for side in env.sides:
        values = [await read(side, REG_SPAD + 4 * number) for number in range(SPADS)]
        assert values == [0] * SPADS, f"side {side.name}: scratchpads out of reset {values}"
    for _ in range(3):
        for side in env.sides:
            number = 0
            while number < SPADS:
                if number + 1 < SPADS and rng.random() < 0.5:
                    pair = [rng.getrandbits(32), rng.getrandbits(32)]
                    await side.host.bar0_write(REG_SPAD + 4 * number, pair)
                    shadow[side.name][number:number + 2] = pair
                    number += 2
                else:
                    value = rng.getrandbits(32)
                    await side.host.bar0_write(REG_SPAD + 4 * number, [value])
                    shadow[side.name][number] = value
                    number += 1
            # a partial write changes nothing
            await side.host.bar0_write(REG_SPAD + 4 * 5, [rng.getrandbits(32)], be=(0x7, 0))
        for side in env.sides:
            for number in range(0, SPADS, 2):
                pair = await read(side, REG_SPAD + 4 * number, 2)
                assert pair == shadow[side.name][number:number + 2], \
                    f"side {side.name}: SPAD{number} and SPAD{number + 1} read {pair}"
            odd = await read(side, REG_SPAD + 4 * 7, 2)
            assert odd == shadow[side.name][7:9], f"side {side.name}: two-DW read at SPAD7 {odd}"
    await settle(env)

    # peer writes behind data, with far posted credit stalled: the poll sees the value only after the data
    failures = []
    running = True

    async def stall_credits(side):
        while running:
            await env.cycles(rng.randint(20, 150))
            side.ctrl.hold_credits()
            await env.cycles(rng.randint(50, 400))
            side.ctrl.release_credits()

    for side in env.sides:
        side.ctrl.set_credits(infinite=["cplh", "cpld"], ph=4, pd=48)
    stallers = [cocotb.start_soon(stall_credits(side)) for side in env.sides]

    async def direction(near, far):
        for round_number in range(24):
            number = round_number % SPADS
            token = rng.getrandbits(32) | 1
            written = random_data_writes(env, near, round_number % 64, rng.randint(1, 6))
            await near.host.bar0_write(REG_PEER_SPAD + 4 * number, [token])
            polls = 0
            while True:
                value = await read(far, REG_SPAD + 4 * number)
                missing = missing_bytes(far.mem, written)
                if value == token:
                    if missing:
                        failures.append(f"{near.name}->{far.name} round {round_number}: SPAD{number} changed "
                                        f"before {len(missing)} byte(s) of earlier data, first at {missing[0]:#x}")
                    break
                polls += 1
                if polls > 400:
                    failures.append(f"{near.name}->{far.name} round {round_number}: SPAD{number} never "
                                    f"took {token:#010x}, reads {value:#010x}")
                    return
            shadow[far.name][number] = token

    await Combine(*(cocotb.start_soon(direction(near, far)) for near, far in pairs(env)))
    running = False
    for task in stallers:
        await task
    for side in env.sides:
        side.ctrl.release_credits()
    await settle(env)
    assert not failures, "\n".join(failures[:10])
    for side in env.sides:
        values = await read(side, REG_SPAD, 2)
        assert values == shadow[side.name][0:2], f"side {side.name}: SPAD0 and SPAD1 read {values}"
    finish(env)


# 3d: TWO-DW PEER WRITES AND PEER ALIASES
@cocotb.test()
async def test_two_dw_peer_writes_and_peer_aliases_read_zero(dut):
    env = await start(dut, "two_dw_peer_tamarind")
    rng = env.rng
    event_vectors = {side.name: EVENT_VECTOR_RESET for side in env.sides}
    for near, far in pairs(env):
        view = Vectors(far)
        await enable_doorbells(far, view, (4, 6))
        what = f"{near.name}->{far.name}"
        spads = {near.name: [rng.getrandbits(32) for _ in range(SPADS)], far.name: [0] * SPADS}
        for side in (near, far):
            for number in range(0, SPADS, 2):
                await side.host.bar0_write(REG_SPAD + 4 * number, spads[side.name][number:number + 2])
        event_vectors[near.name] = rng.randrange(32)
        await near.host.bar0_write(REG_EVENT_VECTOR, [event_vectors[near.name]])
        await settle(env)

        # two peer scratchpads in one write
        pair = [rng.getrandbits(32), rng.getrandbits(32)]
        await near.host.bar0_write(REG_PEER_SPAD + 4 * 2, pair)
        # local SPAD15 and PEER_SPAD0: only the peer DW applies
        local, peer = rng.getrandbits(32), rng.getrandbits(32)
        await near.host.bar0_write(REG_SPAD + 4 * 15, [local, peer])
        # PEER_SPAD15 and the unlisted DW after it
        last = rng.getrandbits(32)
        await near.host.bar0_write(REG_PEER_SPAD + 4 * 15, [last, rng.getrandbits(32)])
        # PEER_DB_SET and the local EVENT_VECTOR
        mark = view.mark()
        await near.host.bar0_write(REG_PEER_DB_SET, [1 << 4, 17])
        await expect_vectors(env, view, mark, [4], f"{what} PEER_DB_SET with EVENT_VECTOR")
        # an unlisted DW and PEER_DB_SET
        mark = view.mark()
        await near.host.bar0_write(REG_PEER_DB_SET - 4, [MASK32, 1 << 6])
        await expect_vectors(env, view, mark, [6], f"{what} PEER_DB_SET as the second DW")

        spads[far.name][2:4] = pair
        spads[far.name][0] = peer
        spads[far.name][15] = last
        for side in (near, far):
            values = []
            for number in range(0, SPADS, 2):
                values += await read(side, REG_SPAD + 4 * number, 2)
            assert values == spads[side.name], f"{what}: side {side.name} scratchpads {[hex(v) for v in values]}"
        assert await read(near, REG_EVENT_VECTOR) == event_vectors[near.name], \
            f"{what}: local EVENT_VECTOR written by a peer write"
        assert await read(far, REG_DB_STATUS) == 1 << 4 | 1 << 6
        assert await read(near, REG_DB_STATUS) == 0

        # peer aliases read 0 on both sides, alone and next to local registers
        for side in (near, far):
            for offset in [REG_PEER_DB_SET] + [REG_PEER_SPAD + 4 * number for number in range(SPADS)]:
                assert await read(side, offset) == 0, f"side {side.name}: peer register {offset:#x} reads nonzero"
            assert await read(side, REG_SPAD + 4 * 15, 2) == [spads[side.name][15], 0]
            assert await read(side, REG_PEER_DB_SET, 2) == [0, event_vectors[side.name]]
        await far.host.bar0_write(REG_DB_STATUS, [MASK32])
        await settle(env)
    finish(env)


# 3e: TABLE, PBA AND RESET VALUES
async def check_reset_values(env, side, what):
    expected = {REG_DB_STATUS: 0, REG_DB_MASK: DB_MASK_RESET, REG_EVENT_VECTOR: EVENT_VECTOR_RESET,
                REG_MSIX_PBA: 0, REG_MSIX_PBA + 4: 0}
    for offset, value in expected.items():
        seen = await read(side, offset)
        assert seen == value, f"{what}: side {side.name} register {offset:#x} reads {seen:#010x}, reset {value:#010x}"
    spads = []
    for number in range(0, SPADS, 2):
        spads += await read(side, REG_SPAD + 4 * number, 2)
    assert spads == [0] * SPADS, f"{what}: side {side.name} scratchpads out of reset"
    for vector in range(MSIX_VECTORS):
        entry = await read(side, entry_offset(vector), 2) + await read(side, entry_offset(vector, 2), 2)
        assert entry == [0, 0, 0, VECTOR_MASKED], f"{what}: side {side.name} MSI-X entry {vector} reads {entry}"
    control = await side.host.cfg_read(CFG_MSIX_CAP)
    assert control >> 30 == 0, f"{what}: side {side.name} MSI-X control bits {control >> 30:#x} out of reset"


@cocotb.test()
async def test_msix_table_pba_read_back_and_reset_values(dut):
    env = await start(dut, "table_readback_marigold")
    rng = env.rng
    for side in env.sides:
        await check_reset_values(env, side, "first reset")

    for side in env.sides:
        table = [[0, 0, 0, VECTOR_MASKED] for _ in range(MSIX_VECTORS)]
        for vector in rng.sample(range(MSIX_VECTORS), MSIX_VECTORS):
            values = [rng.getrandbits(32) for _ in range(4)]
            form = rng.choice(("pairs", "singles", "odd"))
            if form == "pairs":
                await side.host.bar0_write(entry_offset(vector), values[0:2])
                await side.host.bar0_write(entry_offset(vector, 2), values[2:4])
            elif form == "singles":
                for dword in rng.sample(range(4), 4):
                    await side.host.bar0_write(entry_offset(vector, dword), [values[dword]])
            else:
                await side.host.bar0_write(entry_offset(vector), [values[0]])
                await side.host.bar0_write(entry_offset(vector, 1), values[1:3])
                await side.host.bar0_write(entry_offset(vector, 3), [values[3]])
            table[vector] = [values[0] & ~0x3, values[1], values[2], values[3] & VECTOR_MASKED]
        await side.host.bar0_write(REG_MSIX_PBA, [MASK32, MASK32])
        await side.host.bar0_write(REG_EVENT_VECTOR, [MASK32])
        await side.host.bar0_write(REG_DB_MASK, [0x1234_5678])
        for vector in range(MSIX_VECTORS):
            entry = await read(side, entry_offset(vector), 2) + await read(side, entry_offset(vector, 2), 2)
            assert entry == table[vector], f"side {side.name}: MSI-X entry {vector} reads {entry}, written {table[vector]}"
        # a two-DW read across two entries
        across = await read(side, entry_offset(4, 3), 2)
        assert across == [table[4][3], table[5][0]], f"side {side.name}: read across entries 4 and 5 {across}"
        assert await read(side, REG_MSIX_PBA, 2) == [0, 0], f"side {side.name}: PBA written"
        assert await read(side, REG_EVENT_VECTOR) == 0x1F
        assert await read(side, REG_DB_MASK) == 0x1234_5678
    await settle(env)
    finish(env)

    # global reset with every message register away from its reset value
    for side in env.sides:
        await side.host.bar0_write(REG_SPAD, [0xA5A5_0001])
        await msix_control(side, function_mask=True)
    await settle(env)
    await env.reset()
    await env.enumerate()
    for side in env.sides:
        await check_reset_values(env, side, "global reset")
    await settle(env)
    finish(env)


@cocotb.test()
async def test_global_reset_with_doorbells_in_flight(dut):
    env = await start(dut, "reset_in_flight_bramble", tx_pause=0.6)
    rng = env.rng
    views = {}
    for near, far in pairs(env):
        views[far.name] = Vectors(far)
        await enable_doorbells(far, views[far.name], range(MSIX_VECTORS))
        await far.host.bar0_write(REG_SPAD, [0x5A5A_0000 | ord(far.name)])
    await settle(env)

    # doorbells and scratchpad writes behind data in both directions, reset while they drain
    for near, far in pairs(env):
        for bit in range(16):
            random_data_writes(env, near, bit, 2)
            near.host.send(posted_write_tlp(near, REG_PEER_DB_SET, [1 << bit]))
            near.host.send(posted_write_tlp(near, REG_PEER_SPAD + 4 * (bit % SPADS), [rng.getrandbits(32)]))
    await env.wait_for(lambda: all(views[side.name].seen() for side in env.sides), INTERRUPT_LIMIT,
                       "first MSI-X writes before the reset")
    await env.reset()
    after = {side.name: views[side.name].mark() for side in env.sides}
    await env.enumerate()
    for side in env.sides:
        await check_reset_values(env, side, "global reset in mid-traffic")
    await env.cycles(500)
    for side in env.sides:
        late = views[side.name].seen(after[side.name])
        assert not late, f"TX {side.name}: MSI-X writes {late} from before the reset sent after it"

    # doorbells work again once programmed
    for near, far in pairs(env):
        for window, (index, base) in DATA_SEGMENTS[near.name].items():
            await env.program_segment(near, window, index, base)
        view = Vectors(far)
        await enable_doorbells(far, view, (0, 17))
        mark = view.mark()
        random_data_writes(env, near, 0, 3)
        await ring(near, 1 << 17 | 1)
        await expect_vectors(env, view, mark, [0, 17], f"{near.name}->{far.name} after the reset")
    finish(env)


# 3f: CONTAINMENT
def restore_links(env):
    env.recover(*(side for side in env.sides if env.failed[side.name]))


def link_down(env, sides):
    """Drop the links of the given sides in one cycle, through the environment's containment event."""
    env.fail({side: EVENT_LINK_DOWN for side in sides})


@cocotb.test()
async def test_peer_writes_toward_contained_side_dropped_and_counted(dut):
    env = await start(dut, "contained_peer_sorghum")
    near, far = env.a, env.b
    await near.host.bar0_write(REG_CONT_DROPPED, [0])
    await settle(env)

    # a window write and two peer writes queued behind zero posted credit toward B
    far.ctrl.hold_credits()
    far.ctrl.set_credits(ph=0, pd=0)
    data_write(env, near, 0, 0x100, env.rng.randbytes(64))
    await ring(near, 1 << 2)
    await near.host.bar0_write(REG_PEER_SPAD + 4 * 3, [0x1357_9BDF])
    await env.cycles(100)
    queued = 3

    mark = len(far.ctrl.tx_log)
    link_down(env, [far])
    await env.cycles(200)
    far.ctrl.release_credits()
    far.ctrl.set_credits(ph=32, pd=512)

    # peer writes sent while contained
    for number in range(4):
        await ring(near, 1 << number)
        await near.host.bar0_write(REG_PEER_SPAD + 4 * number, [number])
    await settle(env)
    low, high = env.scoreboard.dropped_bounds()
    counted = env.model.cont.dropped if not env.model.cont.dropped_known else 0
    dropped = await read(near, REG_CONT_DROPPED)
    assert dropped == queued + 8, f"CONT_DROPPED reads {dropped}, expected {queued} queued and 8 sent while contained"
    assert low + counted <= dropped <= high + counted, \
        f"CONT_DROPPED {dropped}, the model predicts {low + counted} to {high + counted}"
    env.model.cont.settle_dropped(dropped)
    late = [tlp.summary() for _, tlp in far.ctrl.tx_log[mark:] if tlp is not None and (tlp.fmt, tlp.type) in MEMORY_WRITES]
    assert not late, f"TX B: writes after the link down {late}"
    restore_links(env)
    finish(env)


@cocotb.test()
async def test_event_vector_on_live_side_after_link_down(dut):
    env = await start(dut, "event_vector_quince")
    for live, failed in pairs(env):
        view = Vectors(live)
        await view.program(9)
        await view.program(31)
        await live.host.bar0_write(REG_EVENT_VECTOR, [9])
        await msix_control(live)
        await settle(env)
        mark = view.mark()
        link_down(env, [failed])
        await expect_vectors(env, view, mark, [9], f"link down of {failed.name}")
        restore_links(env)
        await env.reset()
        await env.enumerate()
        for side in env.sides:
            for window, (index, base) in DATA_SEGMENTS[side.name].items():
                await env.program_segment(side, window, index, base)

    # both sides failed in one cycle: no interrupt
    views = [Vectors(side) for side in env.sides]
    marks = []
    for side, view in zip(env.sides, views):
        await view.program(EVENT_VECTOR_RESET)
        await msix_control(side)
    await settle(env)
    marks = [view.mark() for view in views]
    link_down(env, list(env.sides))
    for view, mark in zip(views, marks):
        await expect_quiet(env, view, mark, "both links down")
    restore_links(env)
    finish(env)
