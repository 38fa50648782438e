import cocotb
from cocotbext.pcie.core.tlp import CplStatus, TlpAttr, TlpType
from cocotbext.pcie.core.utils import PcieId

from tb.env import Env, LAYOUTS
from tb.memory import Answer
from tb.model import (
    CYCLES_PER_US, DEVSTS_TRANSACTIONS_PENDING, REG_CPL_TIMEOUT, BAR0_ID_VALUE, BAR0_SHIFT, CAUSE_BAD_FUNCTION, CFG_BAR0, CFG_COMMAND, CFG_DEVICE_CONTROL, CFG_ID,
    CFG_INTERRUPT, CFG_MSIX_CAP, CFG_PMCSR, COMMAND_MASTER, COMMAND_MEMORY, DEVCTL_INITIATE_FLR,
    DEVCTL_NONFATAL_REPORT, DEVCTL_UR_REPORT, DEVICE_ID, DEVSTS_NONFATAL, DEVSTS_UR, ERR_VALID, MASK64,
    REG_CNT_REFUSED, REG_ERR_CAUSE, REG_ERR_HDR0, REG_ID, REG_SIDE, REG_WINDOWS, SEG_SHIFTS, VENDOR_ID,
)

BASE_SPACE = range(0, 0x100, 4)
PENDING = DEVSTS_TRANSACTIONS_PENDING << 16
FAR_LATENCY = 3_000
PENDING_DELAY = 50  # cycles from the piece on TX B to the configuration read of host B
PENDING_SEGMENT = (0, 4, 0x0000_0000_5200_0000)  # window, index and base programmed on side A
EXTENDED_SAMPLES = (0x100, 0x104, 0x148, 0x400, 0x800, 0xFFC)


async def start(dut, seed, enumerate_sides=True, watchdog=60_000):
    env = Env(dut, seed=seed, watchdog=watchdog)
    env.backpressure(tx_pause=0.3, rx_gaps=0.25)
    await env.reset()
    if enumerate_sides:
        await env.enumerate()
    return env


async def read_all(host, registers):
    return {register: await host.cfg_read(register) for register in registers}


def for_both(env, job):
    return [cocotb.start_soon(job(side)) for side in env.sides]


async def join(tasks):
    for task in tasks:
        await task


@cocotb.test()
async def test_enumeration_through_config_requests(dut):
    env = await start(dut, "enumeration_basalt", enumerate_sides=False)
    await env.enumerate()

    for side in env.sides:
        layout = LAYOUTS[side.name]
        state = side.state
        assert state.pcie_id == PcieId(layout.bus, layout.device, 0)
        for bar, base in ((0, layout.bar0), (2, layout.bar2), (4, layout.bar4)):
            low = await side.host.cfg_read(CFG_BAR0 + 4 * bar)
            high = await side.host.cfg_read(CFG_BAR0 + 4 * bar + 4)
            assert (high << 32 | low) & ~0xF == base, f"side {side.name} BAR{bar} reads {high:#x}_{low:#x}"
        command = await side.host.cfg_read(CFG_COMMAND)
        assert command & (COMMAND_MEMORY | COMMAND_MASTER) == COMMAND_MEMORY | COMMAND_MASTER

    await env.quiesce()
    env.check()


@cocotb.test()
async def test_fixed_registers_read_back(dut):
    env = await start(dut, "fixed_registers_cedar", enumerate_sides=False)

    async def job(side):
        host = side.host
        host.target = PcieId(LAYOUTS[side.name].bus, LAYOUTS[side.name].device, 0)
        registers = list(BASE_SPACE) + list(EXTENDED_SAMPLES)
        before = await read_all(host, registers)
        assert before[CFG_ID] == DEVICE_ID << 16 | VENDOR_ID

        # ones into every register, then zeros; fixed fields must not move
        for value in (0xFFFFFFFF, 0x00000000):
            for register in registers:
                data = value & ~DEVCTL_INITIATE_FLR if register == CFG_DEVICE_CONTROL else value
                await host.cfg_write(register, data)
            after = await read_all(host, registers)
            for register in registers:
                assert after[register] == side.state.cfg_read(register), f"side {side.name} register {register:#x}"

    await join(for_both(env, job))
    await env.quiesce()
    env.check()


@cocotb.test()
async def test_bar_sizing_by_writing_all_ones(dut):
    env = await start(dut, "bar_sizing_dolomite", enumerate_sides=False)
    sizes = {0: 1 << BAR0_SHIFT, 2: 1 << (SEG_SHIFTS[0] + 8), 4: 1 << (SEG_SHIFTS[1] + 8)}
    type_bits = {0: 0x4, 2: 0xC, 4: 0xC}

    async def job(side):
        host = side.host
        host.target = PcieId(LAYOUTS[side.name].bus, LAYOUTS[side.name].device, 0)
        for bar in (0, 2, 4):
            register = CFG_BAR0 + 4 * bar
            await host.cfg_write(register, 0xFFFFFFFF)
            await host.cfg_write(register + 4, 0xFFFFFFFF)
            low = await host.cfg_read(register)
            high = await host.cfg_read(register + 4)
            assert low & 0xF == type_bits[bar], f"side {side.name} BAR{bar} type bits {low & 0xF:#x}"
            size = (~((high << 32 | low) & ~0xF) & MASK64) + 1
            assert size == sizes[bar], f"side {side.name} BAR{bar} sized {size:#x}, expected {sizes[bar]:#x}"

            # the high half alone, then the low half alone
            await host.cfg_write(register, 0)
            await host.cfg_write(register + 4, 0)
            await host.cfg_write(register + 4, 0xFFFFFFFF)
            await host.cfg_read(register)
            await host.cfg_read(register + 4)
            await host.cfg_write(register + 4, 0)
            await host.cfg_write(register, 0xFFFFFFFF)
            await host.cfg_read(register)
            await host.cfg_read(register + 4)

    await join(for_both(env, job))
    await env.quiesce()
    env.check()


@cocotb.test()
async def test_bus_device_captured_from_config_writes(dut):
    env = await start(dut, "capture_ember")

    # reads never capture
    for side in env.sides:
        await side.host.cfg_read(CFG_ID, target=PcieId(0x55, 0x07, 0))
        assert side.state.pcie_id == PcieId(LAYOUTS[side.name].bus, LAYOUTS[side.name].device, 0)

    # a write with a new bus and device moves the ID of every later TLP, including forwarded writes
    fresh = {"A": PcieId(0x77, 0x1F, 0), "B": PcieId(0x01, 0x00, 0)}
    for side in env.sides:
        side.host.target = fresh[side.name]
        await side.host.cfg_write(CFG_INTERRUPT, 0x5A)
        await side.host.cfg_read(CFG_INTERRUPT)
        assert side.state.pcie_id == fresh[side.name]

    for side in env.sides:
        await env.program_segment(side, 0, 1, 0x0000_0000_4550_0000)
    for side in env.sides:
        for size in (4, 64, 200):
            side.host.window_write(0, (1 << SEG_SHIFTS[0]) + 0x80, bytes(range(size)))

    await env.quiesce()
    for side in env.sides:
        forwarded = [tlp for _, tlp in side.ctrl.tx_log if tlp.fmt_type in (TlpType.MEM_WRITE, TlpType.MEM_WRITE_64)]
        assert len(forwarded) == 3, f"TX {side.name}: {len(forwarded)} writes"
        assert all(tlp.requester_id == fresh[side.name] for tlp in forwarded)
    env.check()


@cocotb.test()
async def test_config_byte_enable_writes(dut):
    env = await start(dut, "byte_enables_fjord")
    patterns = list(range(16))

    async def job(side):
        host = side.host
        rng = env.rng
        for register in (CFG_INTERRUPT, CFG_COMMAND, CFG_DEVICE_CONTROL, CFG_MSIX_CAP, CFG_PMCSR, CFG_BAR0 + 12):
            for be in patterns:
                value = rng.getrandbits(32)
                if register == CFG_DEVICE_CONTROL:
                    value &= ~DEVCTL_INITIATE_FLR
                if register == CFG_COMMAND:
                    value |= COMMAND_MEMORY | COMMAND_MASTER
                before = side.state.cfg_read(register)
                await host.cfg_write(register, value, be=be)
                after = await host.cfg_read(register)
                if be == 0:
                    assert after == before, f"side {side.name} register {register:#x} changed by a write without byte enables"
        # BAR2 high half back to its enumerated value
        await host.cfg_write(CFG_BAR0 + 12, LAYOUTS[side.name].bar2 >> 32)

    await join(for_both(env, job))
    await env.quiesce()
    env.check()


@cocotb.test()
async def test_config_request_to_other_function_gets_ur(dut):
    env = await start(dut, "other_function_glacier")

    for side in env.sides:
        await side.host.cfg_write(CFG_DEVICE_CONTROL, side.state.device_control | DEVCTL_NONFATAL_REPORT | DEVCTL_UR_REPORT)

    async def job(side):
        host = side.host
        for function in range(1, 8):
            read = host.config_tlp(TlpType.CFG_READ_0, CFG_ID, function)
            completion = await host.request(read)
            assert completion.status == CplStatus.UR and completion.fmt_type == TlpType.CPL
            write = host.config_tlp(TlpType.CFG_WRITE_0, CFG_INTERRUPT, function)
            write.data = bytearray(b"\x33\x00\x00\x00")
            completion = await host.request(write)
            assert completion.status == CplStatus.UR
        # function 0 still answers and its interrupt line was never written
        assert await host.cfg_read(CFG_INTERRUPT) == 0

    await join(for_both(env, job))
    await env.quiesce()

    for side in env.sides:
        cause, = await side.host.bar0_read(REG_ERR_CAUSE)
        assert cause == ERR_VALID | CAUSE_BAD_FUNCTION, f"side {side.name} ERR_CAUSE {cause:#x}"
        header = await side.host.bar0_read(REG_ERR_HDR0, 2)
        header += await side.host.bar0_read(REG_ERR_HDR0 + 8, 2)
        assert header[:3] == side.state.err_header[:3]
        refused, = await side.host.bar0_read(REG_CNT_REFUSED)
        assert refused == 2 * 7, f"side {side.name} CNT_REFUSED {refused}"
        status = await side.host.cfg_read(CFG_DEVICE_CONTROL)
        assert status >> 16 & (DEVSTS_NONFATAL | DEVSTS_UR) == DEVSTS_NONFATAL | DEVSTS_UR
        await side.host.bar0_write(REG_CNT_REFUSED, [0])
        await side.host.bar0_write(REG_ERR_CAUSE, [ERR_VALID])
        cause, = await side.host.bar0_read(REG_ERR_CAUSE)
        assert not cause & ERR_VALID

    await env.quiesce()
    env.check()


@cocotb.test()
async def test_bar0_id_windows_and_side_read(dut):
    env = await start(dut, "bar0_identity_harbor")
    windows = SEG_SHIFTS[1] << 8 | SEG_SHIFTS[0]

    async def job(side):
        host = side.host
        side_bit = 1 if side.name == "B" else 0
        assert await host.bar0_read(REG_ID) == [BAR0_ID_VALUE]
        assert await host.bar0_read(REG_WINDOWS) == [windows]
        assert await host.bar0_read(REG_SIDE) == [side_bit]
        assert await host.bar0_read(REG_ID, 2) == [BAR0_ID_VALUE, windows]
        assert await host.bar0_read(REG_WINDOWS, 2) == [windows, side_bit]
        # partial byte enables still return whole DWs, with byte count and lower address from the enables
        for first_be in range(16):
            assert await host.bar0_read(REG_ID, 1, be=(first_be, 0)) == [BAR0_ID_VALUE]
        for first_be, last_be in ((0xE, 0x1), (0x8, 0x7), (0xC, 0x3), (0x2, 0x4)):
            assert await host.bar0_read(REG_WINDOWS, 2, be=(first_be, last_be)) == [windows, side_bit]

        # ten-bit tags come back whole, with the request's TC and attributes
        for tag, tc, attr in ((0x100, 1, 0x1), (0x2F1, 5, 0x2), (0x3FF, 7, 0x7)):
            read = host.memory_tlp(False, host.bars[0] + REG_SIDE)
            read.address = host.bars[0] + REG_SIDE
            read.length = 1
            read.first_be = 0xF
            read.tag = tag
            read.tc = tc
            read.attr = TlpAttr(attr)
            completion = await host.request(read)
            assert completion.tag == tag and int.from_bytes(completion.data[:4], "little") == side_bit

    await join(for_both(env, job))
    await env.quiesce()
    env.check()


async def pending_bits(env):
    """Device Status Transactions Pending of each side, read by its host, with the model's value at the read."""
    seen = {}
    for side in env.sides:
        value = await side.host.cfg_read(CFG_DEVICE_CONTROL)
        seen[side.name] = (int(bool(value & PENDING)), int(env.model.transactions_pending(side.name)))
    return seen


@cocotb.test()
async def test_transactions_pending_while_a_piece_is_outstanding(dut):
    """Side B's function issues the piece of a read of host A. Transactions Pending reads 1 on side B while the
    piece waits for its far completion, and 0 on side A, then 0 once the piece has completed or timed out."""
    env = await start(dut, "transactions_pending_quartz")
    window, index, base = PENDING_SEGMENT
    await env.program_segment(env.a, window, index, base)
    await env.quiesce()
    env.b.mem.latency = FAR_LATENCY
    failures = []
    for case in ("completed", "timed out"):
        if case == "timed out":
            await env.a.host.bar0_write(REG_CPL_TIMEOUT, [1])
            env.b.mem.plan(Answer(drop=True))
        served = len(env.b.mem.requests)
        handle = env.a.host.window_read(window, (index << SEG_SHIFTS[window]) + 0x400, 64)
        await env.wait_for(lambda: len(env.b.mem.requests) > served, 2_000, f"{case}: piece on TX B")
        await env.cycles(PENDING_DELAY)
        seen = await pending_bits(env)
        left = env.b.mem.requests[served].due - env.cycle
        env.log.info("%s: Transactions Pending (seen, model) %s, far completion due in %d cycles", case, seen, left)
        if seen != {"A": (0, 0), "B": (1, 1)}:
            failures.append(f"{case}: 16-DW read of host A with its piece on TX B: Transactions Pending (read, model) "
                            f"{seen}, expected 1 on side B and 0 on side A")
        if case == "completed" and left <= 0:
            failures.append(f"{case}: stimulus: the far completion was due before the configuration read ended")
        await env.wait_for(lambda: handle.finished, FAR_LATENCY + 2 * CYCLES_PER_US + 2_000, f"{case}: answer")
        await env.quiesce()
        seen = await pending_bits(env)
        if seen != {"A": (0, 0), "B": (0, 0)}:
            failures.append(f"{case}: after the answer: Transactions Pending (read, model) {seen}, expected 0 on both")
    assert not failures, f"{len(failures)} failure(s):\n  " + "\n  ".join(failures)
    env.check()
