from collections import deque

import cocotb
from cocotbext.pcie.core.tlp import CplStatus, TlpType

from tb.env import Env
from tb.model import SEG_SHIFTS

MAKE_TARGET = "make test MODULE=test_read_perf"
READS = 2_000
SETTLE = 300  # answers left out at each end, while the tags fill and drain
READ_BYTES = 512
FAR_LATENCY = 863  # 1.5 us at 575 MHz
POSTED_FIGURE = 256 / 5  # bytes per cycle, one 256-byte write every 5 cycles
TARGET_FRACTION = 0.85
HOST_OUTSTANDING = 240  # below the 256 tags a host model can track

# one segment of window 0, below 4 GB
SEGMENT = (3, 0x0000_0000_5560_0000)


async def start(dut, seed, watchdog):
    env = Env(dut, seed=seed, watchdog=watchdog)
    # no random backpressure or RX gaps, because the figure would then measure the testbench
    env.backpressure(tx_pause=0.0, rx_gaps=0.0)
    await env.reset()
    await env.enumerate(mps=(256, 256), mrrs=(512, 512), ext_tag=(True, True))
    for side in env.sides:
        await env.program_segment(side, 0, SEGMENT[0], SEGMENT[1])
    await env.quiesce()
    return env


def report(env, text):
    env.log.info("RESULT %s (%s)", text, MAKE_TARGET)


def offset(number):
    # 1,024 read slots in the segment keep every read its own address
    return (SEGMENT[0] << SEG_SHIFTS[0]) + READ_BYTES * (number % 1024)


async def measure(env, side, label):
    """Stream READS reads of 512 bytes from side's host and return the steady-state bytes per cycle on TX X."""
    far = side.peer
    mark = len(side.ctrl.tx_log)
    far_mark = len(far.ctrl.rx_log)
    far_tx_mark = len(far.ctrl.tx_log)
    handles = []
    waiting = deque()
    for number in range(READS):
        while len(waiting) >= HOST_OUTSTANDING:
            if waiting[0].finished:
                waiting.popleft()
            else:
                await waiting[0].done.wait()
        handle = side.host.window_read(0, offset(number), READ_BYTES)
        handles.append(handle)
        waiting.append(handle)
    await env.wait_for(lambda: all(handle.finished for handle in handles), 200_000, f"{label}: {READS} reads")

    taken = {id(tlp): cycle for cycle, tlp in side.ctrl.tx_log[mark:]}
    bad = [handle for handle in handles if handle.status != CplStatus.SC or len(handle.data) != READ_BYTES]
    assert not bad, f"{label}: {len(bad)} reads not answered with 512 bytes, first {bad[0].completions[0].summary()}"
    finished = sorted(taken[id(handle.completions[-1])] for handle in handles)
    span = finished[READS - SETTLE - 1] - finished[SETTLE]
    per_read = span / (READS - 2 * SETTLE - 1)
    figure = READ_BYTES / per_read

    far_beats = sum(1 + (len(tlp.data) + 63) // 64 for _, tlp in far.ctrl.rx_log[far_mark:] if tlp is not None)
    far_completions = sum(1 for _, tlp in far.ctrl.rx_log[far_mark:] if tlp is not None and tlp.is_completion())
    pieces = sum(1 for _, tlp in far.ctrl.tx_log[far_tx_mark:] if tlp.fmt_type in (TlpType.MEM_READ, TlpType.MEM_READ_64))
    report(env, f"{label}: {per_read:.2f} cycles per 512-byte read, {figure:.2f} bytes per cycle, "
                f"{100 * figure / POSTED_FIGURE:.1f} % of the posted figure of {POSTED_FIGURE:.1f}, over "
                f"{READS - 2 * SETTLE - 1} reads in steady state ({far_completions} far completions in "
                f"{far_beats} RX beats, {pieces} pieces on TX {far.name})")
    return figure


async def run_both_directions(env, label):
    figures = {}
    for side in env.sides:
        figures[side.name] = await measure(env, side, f"{label}, reads from {side.name} of {side.peer.name}'s memory")
        await env.quiesce()
    env.check()
    return figures


# TARGET
@cocotb.test()
async def test_read_throughput_far_latency_1_5_us(dut):
    """512-byte reads against 863 cycles of far latency with 256-byte far completions and far MRRS 512.

    No random backpressure: TX ready stays high, RX has no gaps, completion credit is infinite and the
    other credits return 2 to 12 cycles after each TLP. One direction at a time, 2,000 reads each."""
    env = await start(dut, "read_rate_lighthouse", watchdog=200_000)
    for side in env.sides:
        side.mem.latency = FAR_LATENCY
        side.mem.split = 256
    figures = await run_both_directions(env, "far MRRS 512, 256-byte completions")
    target = TARGET_FRACTION * POSTED_FIGURE
    report(env, f"read throughput target {target:.2f} bytes per cycle ({READ_BYTES / target:.2f} cycles per read), "
                f"measured {', '.join(f'{name} {figure:.2f}' for name, figure in figures.items())}")
    short = {name: figure for name, figure in figures.items() if figure < target}
    assert not short, f"reads below {target:.2f} bytes per cycle: {short}"


@cocotb.test()
async def test_read_throughput_both_directions_at_once(dut):
    """The target's reads from both hosts at once, so each TX carries its own side's answers and the other side's
    pieces, as the posted figure is measured with both directions at once. Same conditions as above."""
    env = await start(dut, "read_rate_causeway", watchdog=200_000)
    for side in env.sides:
        side.mem.latency = FAR_LATENCY
        side.mem.split = 256
    label = "both directions at once, far MRRS 512, 256-byte completions"
    tasks = [cocotb.start_soon(measure(env, side, f"{label}, reads from {side.name} of {side.peer.name}'s memory"))
             for side in env.sides]
    figures = {}
    for side, task in zip(env.sides, tasks):
        figures[side.name] = await task
    await env.quiesce()
    env.check()
    target = TARGET_FRACTION * POSTED_FIGURE
    report(env, f"read throughput target {target:.2f} bytes per cycle, both directions at once, measured "
                f"{', '.join(f'{name} {figure:.2f}' for name, figure in figures.items())}")
    short = {name: figure for name, figure in figures.items() if figure < target}
    assert not short, f"reads below {target:.2f} bytes per cycle with both directions at once: {short}"


# OTHER SHAPES, MEASURED ONLY
@cocotb.test()
async def test_read_throughput_far_mrrs_256(dut):
    """The same reads with far MRRS 256, so each read takes two tags. Printed, not checked against a target."""
    env = await start(dut, "read_rate_harbour", watchdog=200_000)
    for side in env.sides:
        side.mem.latency = FAR_LATENCY
        side.mem.split = 256
        await env.device_control(side, mrrs=256)
    await env.quiesce()
    await run_both_directions(env, "far MRRS 256, 256-byte completions")


@cocotb.test()
async def test_read_throughput_64_byte_far_completions(dut):
    """The same reads answered with 64-byte far completions at far MRRS 512. Printed, not checked."""
    env = await start(dut, "read_rate_jetty", watchdog=250_000)
    for side in env.sides:
        side.mem.latency = FAR_LATENCY
        side.mem.split = 64
    await run_both_directions(env, "far MRRS 512, 64-byte completions")
