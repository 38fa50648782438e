import cocotb
from cocotbext.pcie.core.tlp import CplStatus

from gate_trace import PortTrace
from tb.env import Env
from tb.model import CFG_COMMAND, CFG_DEVICE_CONTROL, SEG_SHIFTS

WINDOW = 0
SEGMENT = 1
BASE = {"A": 0x0000_0000_6A00_0000, "B": 0x0000_0042_0030_0000}
WRITES = ((0x0100, 64), (0x0243, 29))
READ = (0x0100, 64)


def offset_of(start):
    return (SEGMENT << SEG_SHIFTS[WINDOW]) + start


# Posted writes and a read cross the bridge in each direction, between configuration reads
@cocotb.test()
async def test_gate_writes_read_and_config_both_directions(dut):
    env = Env(dut, seed="gate_top_quince", watchdog=40_000)
    trace = PortTrace(env)
    await env.reset()
    trace.phase("reset released")
    await env.enumerate()
    trace.phase("enumeration done")
    for side in env.sides:
        await env.program_segment(side, WINDOW, SEGMENT, BASE[side.name])
    trace.phase("segments programmed")
    await env.quiesce()
    trace.phase("quiet after programming")

    # WRITES, THEN A READ BACK
    written = {}
    for side in env.sides:
        for start, size in WRITES:
            data = bytes(env.rng.getrandbits(8) for _ in range(size))
            side.host.window_write(WINDOW, offset_of(start), data)
            written[(side.name, start)] = data
    trace.phase("writes queued")
    handles = {side.name: side.host.window_read(WINDOW, offset_of(READ[0]), READ[1]) for side in env.sides}
    await env.wait_for(lambda: all(handle.finished for handle in handles.values()), 20_000, "both read answers")
    for handle in handles.values():
        await handle.wait()
    trace.phase("reads answered")
    for name, handle in handles.items():
        assert handle.status == CplStatus.SC, f"read from side {name} answered with {handle.status!s}"
        assert bytes(handle.data) == written[(name, READ[0])], f"read from side {name} differs from its write"

    # CONFIGURATION AFTER TRAFFIC
    for side in env.sides:
        command = await side.host.cfg_read(CFG_COMMAND)
        control = await side.host.cfg_read(CFG_DEVICE_CONTROL)
        assert command is not None and control is not None, f"side {side.name}: configuration read without data"
    trace.phase("configuration reads done")
    await env.quiesce()
    trace.phase("quiet at the end")
    env.check()
