import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.pcie.core.tlp import CplStatus, TlpType
from cocotbext.pcie.core.utils import PcieId

from tb.env import Env, LAYOUTS
from tb.model import (
    CFG_BAR0, CFG_BAR1, CFG_COMMAND, COMMAND_MEMORY, CONT_ALL_ONES, CONT_ARM, CONT_FAILED_B, CONT_HAS_HEADER,
    CONT_VALID, CPL_TIMEOUT_MAX, CPL_TIMEOUT_MIN, EVENT_LINK_DOWN, MASK32, REG_CONT_CAUSE, REG_CONT_CTRL,
    REG_CONT_DROPPED, REG_CONT_HDR0, REG_CONT_STATUS, REG_CPL_TIMEOUT, REG_STALL_TIMEOUT, RESET_SETTLE,
    STATUS_ARMED, STATUS_CONTAINED, STATUS_FLUSHED, STATUS_IN_RESET,
)
from tb.tlp_stream import header_dwords
from test_cont import ENVS, PLACES, after_rearm_traffic, place_offset, program_segments, reenumerate, start, with_context

REG_CONT_GAP = 0x10C  # between CONT_CAUSE and CONT_HDR0, not listed
NAMES = {
    REG_CONT_STATUS: "CONT_STATUS", REG_CONT_CTRL: "CONT_CTRL", REG_CONT_CAUSE: "CONT_CAUSE", REG_CONT_GAP: "0x10C",
    REG_CONT_DROPPED: "CONT_DROPPED", REG_CPL_TIMEOUT: "CPL_TIMEOUT", REG_STALL_TIMEOUT: "STALL_TIMEOUT",
    **{REG_CONT_HDR0 + 4 * index: f"CONT_HDR{index}" for index in range(4)},
}
READS = ((REG_CONT_STATUS, 2), (REG_CONT_CAUSE, 2), (REG_CONT_HDR0, 2), (REG_CONT_HDR0 + 8, 2),
         (REG_CONT_DROPPED, 1), (REG_CPL_TIMEOUT, 2))
BRIDGE_WIDE = (REG_CONT_STATUS, REG_CONT_CAUSE, REG_CONT_GAP, REG_CONT_HDR0, REG_CONT_HDR0 + 4, REG_CONT_HDR0 + 8,
               REG_CONT_HDR0 + 12, REG_CONT_DROPPED)
PER_SIDE_RESET = {REG_CONT_CTRL: 0, REG_CPL_TIMEOUT: CPL_TIMEOUT_MAX, REG_STALL_TIMEOUT: 0}
TIMEOUT_WRITES = (0, CPL_TIMEOUT_MIN, CPL_TIMEOUT_MAX, CPL_TIMEOUT_MAX + 1, 0xFFFF, 0x1_0000, 0xFFFF_09C4, MASK32)


# REQUESTS QUEUED AT ONCE
def issue(host, tlp):
    """Queue a non-posted TLP on RX now; the list returned receives its completion."""
    answer = []
    host.env.scoreboard.wait_completion(host.side.name, tlp.requester_id, tlp.tag, answer.append)
    host.send(tlp)
    return answer


def read_tlp(host, offset, dwords):
    address = host.bars[0] + offset
    tlp = host.memory_tlp(False, address)
    tlp.tag = host.allocate_tag()
    tlp.address = address
    tlp.length = dwords
    tlp.first_be, tlp.last_be = 0xF, 0xF if dwords > 1 else 0
    return tlp


def queue_reads(env, side):
    reads = list(READS)
    env.rng.shuffle(reads)
    queued = []
    for offset, dwords in reads:
        tlp = read_tlp(side.host, offset, dwords)
        queued.append((offset, dwords, tlp, issue(side.host, tlp)))
    return queued


def first_access(env, side):
    """Place BAR0 and set Memory Space Enable, then read the containment block, all queued in this cycle.

    The side's requests thus reach the bridge in the first cycles it accepts them after its reset."""
    host = side.host
    layout = LAYOUTS[side.name]
    host.target = PcieId(layout.bus, layout.device, 0)
    host.bars[0] = layout.bar0
    for register, value in ((CFG_BAR0, layout.bar0 & MASK32), (CFG_BAR1, layout.bar0 >> 32),
                            (CFG_COMMAND, COMMAND_MEMORY)):
        tlp = host.config_tlp(TlpType.CFG_WRITE_0, register)
        tlp.data = bytearray(value.to_bytes(4, "little"))
        issue(host, tlp)
    return queue_reads(env, side)


async def collect(env, side, queued, what, limit=3_000):
    """Register values of the reads queued, by offset, and the cycle the first read was taken on RX."""
    await env.wait_for(lambda: all(answer for *_, answer in queued), limit, f"{what}: side {side.name} reads answered")
    values = {}
    for offset, dwords, tlp, answer in queued:
        completion = answer[0]
        assert completion is not None and completion.status == CplStatus.SC and len(completion.data) == 4 * dwords, \
            f"{what}: side {side.name} read of {NAMES[offset]} answered with " \
            f"{'nothing' if completion is None else completion.summary()}"
        for index in range(dwords):
            values[offset + 4 * index] = int.from_bytes(completion.data[4 * index:4 * index + 4], "little")
    return values, min(tlp.rx_cycle for _, _, tlp, _ in queued)


async def read_block(env, side, what):
    values, _ = await collect(env, side, queue_reads(env, side), what)
    return values


# EXPECTED VALUES
def bridge_values(contained=False, armed=(), in_reset=(), cause=0, header=None, dropped=0):
    status = STATUS_CONTAINED if contained else 0
    for name in armed:
        status |= STATUS_ARMED[name]
    for name in in_reset:
        status |= STATUS_IN_RESET[name]
    want = {REG_CONT_STATUS: status, REG_CONT_CAUSE: cause, REG_CONT_GAP: 0, REG_CONT_DROPPED: dropped}
    for index in range(4):
        want[REG_CONT_HDR0 + 4 * index] = header[index] if header else 0
    return want


def per_side_values(side):
    """The per-side registers as the model holds them."""
    state = side.state
    return {REG_CONT_CTRL: CONT_ALL_ONES if state.all_ones else 0, REG_CPL_TIMEOUT: state.cpl_timeout,
            REG_STALL_TIMEOUT: state.stall_timeout}


def check(what, side, values, want, status_open=0):
    """The flush bit is left open, because the specification defines it only for the flush after an event."""
    problems = []
    for offset, value in want.items():
        mask = MASK32 & ~(STATUS_FLUSHED | status_open) if offset == REG_CONT_STATUS else MASK32
        if values[offset] & mask != value & mask:
            problems.append(f"{NAMES[offset]} {values[offset]:#x}, expected {value:#x}"
                            + (f" under mask {mask:#x}" if mask != MASK32 else ""))
    assert not problems, f"{what}, read by side {side.name}: " + "; ".join(problems)


def check_same(what, values, status_open=0):
    """Bridge-wide registers read the same through both BAR0s."""
    problems = []
    for offset in BRIDGE_WIDE:
        mask = MASK32 & ~(STATUS_FLUSHED | status_open) if offset == REG_CONT_STATUS else MASK32
        if values["A"][offset] & mask != values["B"][offset] & mask:
            problems.append(f"{NAMES[offset]} {values['A'][offset]:#x} on A, {values['B'][offset]:#x} on B")
    assert not problems, f"{what}: bridge-wide registers differ between the sides: " + "; ".join(problems)


async def check_both(env, what, bridge, status_open=0):
    values = {}
    for side in env.sides:
        values[side.name] = await read_block(env, side, what)
        check(what, side, values[side.name], {**bridge, **per_side_values(side)}, status_open)
    check_same(what, values, status_open)
    return values


async def write(env, side, offset, words, be=None):
    """A BAR0 write, then quiet, so that a read from either side meets its effect."""
    await side.host.bar0_write(offset, words, be)
    await env.quiesce()


# GLOBAL RESET
@cocotb.test()
@with_context
async def test_cont_regs_reset_values_with_one_link_late(dut):
    """Out of the global reset one side's link stays down: the other side reads the containment block in its first
    cycles, with the late side's reset bit set, then the late side reads it the same way once its link is up."""
    env = Env(dut, seed="cont_regs_reset_ivory", watchdog=200_000)
    ENVS.append(env)
    env.backpressure(tx_pause=0.3, rx_gaps=0)
    early, late = env.rng.sample(env.sides, 2)

    # The reset raises every link input, so the late one is lowered once the reset has begun.
    resetting = cocotb.start_soon(env.reset())
    await RisingEdge(dut.i_clk)
    late.ctrl.drive("link_up", 0)
    env.model.cont.set_in_reset(late.name, True)
    await resetting
    release = env.cycle
    what = f"global reset, side {late.name} link down"
    values, taken = await collect(env, early, first_access(env, early), what)
    env.log.info("%s: side %s read taken %d cycles after the reset release", what, early.name, taken - release)
    check(what, early, values, {**bridge_values(in_reset=(late.name,)), **PER_SIDE_RESET})

    await env.cycles(env.rng.randint(RESET_SETTLE, 2 * RESET_SETTLE))
    values = await read_block(env, early, f"{what}, later")
    check(f"{what}, later", early, values, {**bridge_values(in_reset=(late.name,)), **PER_SIDE_RESET})
    assert late.ctrl.grants == 0, f"side {late.name}: {late.ctrl.grants} NP grants while its link was down"

    # late link up, not an event
    what = f"side {late.name} link up after the global reset"
    env.model.now = env.cycle
    late.ctrl.drive("link_up", 1)
    env.model.cont.set_in_reset(late.name, False)
    rising = env.cycle
    queued = {late.name: first_access(env, late), early.name: queue_reads(env, early)}
    values = {}
    values[late.name], taken = await collect(env, late, queued[late.name], what)
    values[early.name], _ = await collect(env, early, queued[early.name], what)
    env.log.info("%s: read taken %d cycles after the link rose", what, taken - rising)
    for side in env.sides:
        check(what, side, values[side.name], {**bridge_values(), **PER_SIDE_RESET}, STATUS_IN_RESET[late.name])
    check_same(what, values, STATUS_IN_RESET[late.name])

    await env.cycles(RESET_SETTLE)
    values = {side.name: await read_block(env, side, f"{what}, later") for side in env.sides}
    for side in env.sides:
        check(f"{what}, later", side, values[side.name], {**bridge_values(), **PER_SIDE_RESET})
    check_same(f"{what}, later", values)

    # windows cross, so the bridge is armed
    env.backpressure(tx_pause=0.3, rx_gaps=0.2)
    await env.enumerate(ext_tag=(True, True))
    for side in env.sides:
        await program_segments(env, side)
    await env.quiesce()
    await after_rearm_traffic(env, writes=12, reads=4)


# LINK DOWN AND RE-ENUMERATION
async def relink_round(env, failed):
    rng = env.rng
    live = failed.peer
    what = f"link down of side {failed.name}"

    # per-side registers away from their reset values
    for side in env.sides:
        # STALL_TIMEOUT is at least 20 ms, far beyond any egress wait of this test
        await side.host.bar0_write(REG_CONT_CTRL, [CONT_ALL_ONES])
        await side.host.bar0_write(REG_CPL_TIMEOUT, [rng.randint(CPL_TIMEOUT_MIN, CPL_TIMEOUT_MAX - 1)])
        await side.host.bar0_write(REG_STALL_TIMEOUT, [rng.randint(20_000, 0xFFFF)])
    await env.quiesce()
    await check_both(env, f"{what}, before", bridge_values())
    programmed = per_side_values(live)

    # event on a quiet bridge, then writes from the live host
    env.fail({failed: EVENT_LINK_DOWN})
    event = env.cycle
    await env.cycles(rng.randint(100, 300))
    writes = []
    for number in range(rng.randint(2, 5)):
        place = rng.choice(PLACES)
        size = rng.randrange(4, 65, 4)
        writes.append(live.host.window_write(place[0], place_offset(place, 0x2_0000 + 0x100 * number),
                                             bytes(rng.getrandbits(8) for _ in range(size))))
    await env.quiesce()
    await write(env, live, REG_CONT_CTRL, [CONT_ARM | CONT_ALL_ONES])
    await env.cycles(max(0, event + RESET_SETTLE - env.cycle))

    words = header_dwords(writes[0])
    cause = CONT_VALID | CONT_HAS_HEADER | EVENT_LINK_DOWN | (CONT_FAILED_B if failed.name == "B" else 0)
    record = dict(contained=True, armed=(live.name,), cause=cause, header=words + [0] * (4 - len(words)),
                  dropped=len(writes))
    values = await read_block(env, live, f"{what}, while down")
    check(f"{what}, while down", live, values, {**bridge_values(in_reset=(failed.name,), **record), **programmed})

    # first reads of the failed side once its link is up, and the live side's in the same cycle
    failed.ctrl.rx_gaps(0)
    env.recover(failed)
    rising = env.cycle
    queued = {failed.name: first_access(env, failed), live.name: queue_reads(env, live)}
    first = f"{what}, first reads after it returns"
    values = {}
    values[failed.name], taken = await collect(env, failed, queued[failed.name], first)
    values[live.name], _ = await collect(env, live, queued[live.name], first)
    env.log.info("%s: side %s read taken %d cycles after the link rose", first, failed.name, taken - rising)
    failed.ctrl.rx_gaps(0.2)
    opened = STATUS_IN_RESET[failed.name]  # the function reset ends around these reads
    check(first, failed, values[failed.name], {**bridge_values(**record), **PER_SIDE_RESET}, opened)
    check(first, live, values[live.name], {**bridge_values(**record), **programmed}, opened)
    check_same(first, values, opened)

    await reenumerate(env, failed)
    await env.cycles(max(0, rising + RESET_SETTLE - env.cycle))
    await check_both(env, f"{what}, after re-enumeration", bridge_values(**record))
    assert per_side_values(failed) == PER_SIDE_RESET, f"{what}: the model kept side {failed.name}'s per-side registers"

    # read-only bits and the gap ignore writes
    writer = rng.choice(env.sides)
    await write(env, writer, REG_CONT_STATUS, [MASK32])
    await write(env, writer, REG_CONT_CAUSE, [MASK32 & ~CONT_VALID, MASK32])
    await write(env, writer, REG_CONT_HDR0, [MASK32, MASK32])
    await write(env, writer, REG_CONT_HDR0 + 8, [MASK32, MASK32])
    await write(env, failed, REG_CONT_CTRL, [MASK32 & ~CONT_ARM])
    await check_both(env, f"{what}, after writes to read-only bits from side {writer.name}", bridge_values(**record))

    # CPL_TIMEOUT clamped, STALL_TIMEOUT 16 bits, partial writes ignored
    for value in rng.sample(TIMEOUT_WRITES, len(TIMEOUT_WRITES)) + [rng.randint(CPL_TIMEOUT_MIN, CPL_TIMEOUT_MAX)]:
        await failed.host.bar0_write(REG_CPL_TIMEOUT, [value])
        read = (await failed.host.bar0_read(REG_CPL_TIMEOUT))[0]
        assert read == failed.state.cpl_timeout, \
            f"{what}: CPL_TIMEOUT reads {read} after a write of {value:#x}, expected {failed.state.cpl_timeout}"
    kept = failed.state.cpl_timeout
    await failed.host.bar0_write(REG_CPL_TIMEOUT, [kept % CPL_TIMEOUT_MAX + 1], be=(0x3, 0))
    read = (await failed.host.bar0_read(REG_CPL_TIMEOUT))[0]
    assert read == kept, f"{what}: CPL_TIMEOUT reads {read} after a partial write, expected {kept} kept"
    await failed.host.bar0_write(REG_STALL_TIMEOUT, [MASK32])
    read = (await failed.host.bar0_read(REG_STALL_TIMEOUT))[0]
    assert read == 0xFFFF, f"{what}: STALL_TIMEOUT reads {read:#x} after a write of all ones"
    await write(env, failed, REG_STALL_TIMEOUT, [0])

    # CONT_DROPPED cleared by any write, the record by bit 31
    writer = rng.choice(env.sides)
    await write(env, writer, REG_CONT_DROPPED, [rng.getrandbits(32)])
    env.scoreboard.settle_dropped()
    record["dropped"] = 0
    await check_both(env, f"{what}, after a write to CONT_DROPPED from side {writer.name}", bridge_values(**record))
    writer = rng.choice(env.sides)
    await write(env, writer, REG_CONT_CAUSE, [CONT_VALID])
    record.update(cause=0, header=None)
    await check_both(env, f"{what}, after the record was cleared from side {writer.name}", bridge_values(**record))

    # re-arm, then an arm write while armed changes nothing
    await env.rearm(order=tuple(rng.sample("AB", 2)))
    await check_both(env, f"{what}, after re-arm", bridge_values())
    writer = rng.choice(env.sides)
    await write(env, writer, REG_CONT_CTRL, [CONT_ARM])
    await check_both(env, f"{what}, after an arm write while armed", bridge_values())


@cocotb.test()
@with_context
async def test_cont_regs_across_link_down_and_reenumeration(dut):
    """Link down of each side in turn with the per-side registers programmed: the failed side's come back at reset
    values, the bridge-wide ones keep the record and count and read the same on both sides, then the clears,
    the CPL_TIMEOUT clamp and the read-only bits."""
    env = await start(dut, "cont_regs_relink_cedar", watchdog=400_000)
    for failed in env.rng.sample(env.sides, 2):
        await relink_round(env, failed)
    await after_rearm_traffic(env, writes=16, reads=6)
