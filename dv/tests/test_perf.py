import cocotb
from cocotbext.pcie.core.tlp import CplStatus, TlpType

from tb.env import Env
from tb.model import CFG_DEVICE_CONTROL, CFG_ID, REG_CNT_REFUSED, REG_SEG_TABLE, SEG_SHIFTS
from tb.tlp_stream import TnbTlp

CLOCK_MHZ = 575
THROUGHPUT_WRITES = 10_000
THROUGHPUT_TARGET = 5.0  # cycles per 256-byte write, each direction at once
LATENCY_TARGET = 12  # cycles from RX header beat to TX header beat
LATENCY_SIZES = range(1, 65)  # every DW count up to 256 bytes
MAKE_TARGET = "make test MODULE=test_perf"
WRITE_FORMS = (TlpType.MEM_WRITE, TlpType.MEM_WRITE_64)

# window 0 translates below 4 GB and window 1 above, so both header forms leave TX
SEGMENTS = {0: (3, 0x0000_0000_5550_0000), 1: (4, 0x0000_0077_0000_0000)}


def segment_offset(window, offset):
    return (SEGMENTS[window][0] << SEG_SHIFTS[window]) + offset


def unmapped_offset(window, offset):
    """An offset in a segment that no test here makes valid, so reads there are refused locally."""
    return ((SEGMENTS[window][0] + 2) << SEG_SHIFTS[window]) + offset


def writes_out(side, start=0):
    return [(cycle, tlp) for cycle, tlp in side.ctrl.tx_log[start:] if tlp.fmt_type in WRITE_FORMS]


def report(env, text):
    env.log.info("RESULT %s (%s)", text, MAKE_TARGET)


async def start(dut, seed, watchdog, tx_pause=0.0, rx_gaps=0.0, initial_credits=None):
    env = Env(dut, seed=seed, watchdog=watchdog)
    env.backpressure(tx_pause=tx_pause, rx_gaps=rx_gaps)
    # Initial limits are set before the reset, because a limit may only grow afterwards
    for name, limits in (initial_credits or {}).items():
        getattr(env, name).ctrl.set_credits(**limits)
    await env.reset()
    await env.enumerate()
    for side in env.sides:
        for window, (index, base) in SEGMENTS.items():
            await env.program_segment(side, window, index, base)
    await env.quiesce()
    return env


async def wait_for(env, condition, limit, what):
    for _ in range(limit):
        if condition():
            return
        await env.cycles(1)
    raise AssertionError(f"{what} not seen within {limit} cycles")


# TARGETS
@cocotb.test()
async def test_posted_throughput_both_directions(dut):
    """10,000 writes of 256 bytes each way at once, no backpressure, credits returned within 12 cycles."""
    env = await start(dut, "throughput_meridian", watchdog=150_000)
    rng = env.rng
    marks = {side.name: len(side.ctrl.tx_log) for side in env.sides}
    for number in range(THROUGHPUT_WRITES):
        for side in env.sides:
            window = number % 2
            # 64 slots per window keep the memory models small; the scoreboard still matches every write
            side.host.window_write(window, segment_offset(window, 0x100 * (number % 64)), rng.randbytes(256))
    await env.quiesce(max_cycles=120_000)

    results = {}
    for side in env.sides:
        cycles = [cycle for cycle, _ in writes_out(side, marks[side.name])]
        assert len(cycles) == THROUGHPUT_WRITES, f"TX {side.name}: {len(cycles)} writes out of {THROUGHPUT_WRITES}"
        span = cycles[-1] - cycles[0]
        per_write = span / (len(cycles) - 1)
        gaps = [later - earlier for earlier, later in zip(cycles, cycles[1:])]
        results[side.name] = per_write
        report(env, f"posted throughput {side.peer.name} to {side.name}: {len(cycles)} writes of 256 bytes, "
                    f"{span} cycles from first to last header, {per_write:.3f} cycles per write "
                    f"(target {THROUGHPUT_TARGET:.0f}), {256 * CLOCK_MHZ * 1e6 / per_write / 1e9:.1f} GB/s at "
                    f"{CLOCK_MHZ} MHz, longest gap {max(gaps)} cycles")
    env.check()
    for name, per_write in results.items():
        assert per_write <= THROUGHPUT_TARGET, \
            f"TX {name}: {per_write:.3f} cycles per 256-byte write, target {THROUGHPUT_TARGET}"


@cocotb.test()
async def test_posted_latency_unloaded_every_size(dut):
    """One write at a time, every size from 1 DW to 256 bytes, both windows, both directions."""
    env = await start(dut, "latency_saffron", watchdog=60_000)
    rng = env.rng
    worst = (0, None)
    over = []
    for side in env.sides:
        peer = side.peer
        for window in (0, 1):
            figures = []
            for dwords in LATENCY_SIZES:
                rx_mark = len(side.ctrl.rx_log)
                tx_mark = len(peer.ctrl.tx_log)
                side.host.window_write(window, segment_offset(window, 0x1000 + 0x100 * (dwords % 8)),
                                       rng.randbytes(4 * dwords))
                await wait_for(env, lambda: len(peer.ctrl.tx_log) > tx_mark, 200, f"write of {dwords} DW")
                rx_cycle, sent = side.ctrl.rx_log[rx_mark]
                tx_cycle, tlp = peer.ctrl.tx_log[tx_mark]
                assert sent is not None and tlp.fmt_type in WRITE_FORMS and tlp.length == dwords, \
                    f"TX {peer.name}: expected the write of {dwords} DW, saw {tlp.summary()}"
                latency = tx_cycle - rx_cycle
                figures.append(latency)
                if latency > worst[0]:
                    worst = (latency, f"{side.name} to {peer.name}, window {window}, {dwords} DW")
                if latency > LATENCY_TARGET:
                    over.append(f"{side.name} to {peer.name} window {window} {dwords} DW: {latency} cycles")
                # let credits come back and the pipeline drain, so the next write finds it unloaded
                await env.cycles(24)
            report(env, f"posted latency {side.name} to {peer.name} window {window}: "
                        f"{min(figures)} to {max(figures)} cycles over 1 to 64 DW")
    report(env, f"posted latency worst case {worst[0]} cycles ({worst[1]}), target {LATENCY_TARGET}")
    env.check()
    assert not over, f"{len(over)} writes over {LATENCY_TARGET} cycles: " + "; ".join(over[:8])


@cocotb.test()
async def test_one_beat_tlps_leave_back_to_back(dut):
    """32 reads of an unmapped segment wait on a held TX; once released their UR completions take 32 consecutive beats."""
    env = await start(dut, "back_to_back_cinder", watchdog=40_000)
    for side in env.sides:
        assert side.ctrl.grants == 32, f"side {side.name}: {side.ctrl.grants} grants at rest, expected 32"
        side.ctrl.sink.pause = True
    marks = {side.name: (len(side.ctrl.rx_log), len(side.ctrl.tx_log)) for side in env.sides}
    for side in env.sides:
        for number in range(32):
            tlp = TnbTlp()
            tlp.fmt_type = TlpType.MEM_READ
            tlp.requester_id = side.host.requester_id
            tlp.tag = side.host.allocate_tag()
            tlp.address = side.host.bars[2] + unmapped_offset(0, 0x40 * number)
            tlp.length = 1
            tlp.first_be = 0xF
            side.host.send(tlp)
    await wait_for(env, lambda: all(len(side.ctrl.rx_log) - marks[side.name][0] == 32 for side in env.sides),
                   400, "32 reads accepted on each RX")
    # long enough for every completion to be built and waiting at the egress, even at one per 8 cycles
    await env.cycles(8 * 32)
    for side in env.sides:
        assert len(side.ctrl.tx_log) == marks[side.name][1], f"TX {side.name} sent while tready was low"
        side.ctrl.sink.pause = False
    await env.quiesce()

    for side in env.sides:
        out = side.ctrl.tx_log[marks[side.name][1]:]
        assert len(out) == 32 and all(tlp.is_completion() and tlp.status == CplStatus.UR for _, tlp in out), \
            f"TX {side.name}: {[tlp.summary() for _, tlp in out][:4]}"
        cycles = [cycle for cycle, _ in out]
        idle = sum(later - earlier - 1 for earlier, later in zip(cycles, cycles[1:]))
        report(env, f"one-beat completions on TX {side.name}: 32 in {cycles[-1] - cycles[0] + 1} cycles, "
                    f"{idle} idle cycles between them")
        assert idle == 0, f"TX {side.name}: {idle} idle cycles among 32 one-beat completions, cycles {cycles}"
    env.check()


# PROGRESS UNDER FLOW CONTROL
@cocotb.test()
async def test_write_waits_for_posted_data_credit(dut):
    """A write held by zero posted data credit waits while other traffic on that TX keeps moving."""
    env = await start(dut, "data_credit_heather", watchdog=60_000, tx_pause=0.3, rx_gaps=0.25,
                      initial_credits={"b": {"pd": 0}})
    rng = env.rng
    near, far = env.a, env.b
    far.ctrl.hold_credits()
    far_mark = len(far.ctrl.tx_log)
    near_mark = len(near.ctrl.tx_log)

    sizes = [256, 64, 4, 200, 256, 1]
    for number, size in enumerate(sizes):
        near.host.window_write(number % 2, segment_offset(number % 2, 0x2000 + 0x100 * number), rng.randbytes(size))
    for number in range(12):
        far.host.window_write(0, segment_offset(0, 0x8000 + 0x100 * number), rng.randbytes(128))

    # completions on the held TX and writes the other way still flow
    for number in range(10):
        value = await far.host.cfg_read(CFG_ID)
        assert value is not None, "configuration read on the held side got no data"
        await far.host.bar0_read(REG_SEG_TABLE[0] + 8 * SEGMENTS[0][0], 2)
        await near.host.cfg_read(CFG_DEVICE_CONTROL)
    await env.cycles(300)
    held = writes_out(far, far_mark)
    assert not held, f"TX {far.name}: {held[0][1].summary()} left with no posted data credit"
    completions = [tlp for _, tlp in far.ctrl.tx_log[far_mark:] if tlp.is_completion()]
    assert len(completions) == 20, f"TX {far.name}: {len(completions)} completions while writes were held"
    assert len(writes_out(near, near_mark)) == 12, f"TX {near.name}: writes the other way did not all arrive"

    # room for exactly the first 256-byte write
    far.ctrl.set_credits(pd=16)
    await env.cycles(300)
    out = writes_out(far, far_mark)
    assert len(out) == 1 and out[0][1].length == 64, \
        f"TX {far.name}: {[tlp.summary() for _, tlp in out]} with 16 data credits, expected the first write only"

    far.ctrl.set_credits(pd=512)
    far.ctrl.release_credits()
    await env.quiesce()
    assert len(writes_out(far, far_mark)) == len(sizes), f"TX {far.name}: held writes did not all drain"
    env.check()


@cocotb.test()
async def test_writes_pass_reads_waiting_for_grants(dut):
    """With TX held, 40 reads of an unmapped segment fill every grant and the writes behind them still cross."""
    env = await start(dut, "grants_juniper", watchdog=60_000, tx_pause=0.3, rx_gaps=0.25)
    rng = env.rng
    for side in env.sides:
        side.ctrl.tx_pause(0)
        side.ctrl.sink.pause = True
        side.peer.ctrl.tx_pause(0.3)
        tx_mark = len(side.ctrl.tx_log)
        far_mark = len(side.peer.ctrl.tx_log)
        await side.host.bar0_write(REG_CNT_REFUSED, [0])

        for number in range(40):
            tlp = TnbTlp()
            tlp.fmt_type = TlpType.MEM_READ_64
            tlp.requester_id = side.host.requester_id
            tlp.tag = side.host.allocate_tag()
            tlp.address = side.host.bars[4] + unmapped_offset(1, 0x40 * number)
            tlp.length = 2
            tlp.first_be, tlp.last_be = 0xF, 0xF
            side.host.send(tlp)
        for number in range(16):
            side.host.window_write(number % 2, segment_offset(number % 2, 0x4000 + 0x100 * number), rng.randbytes(96))

        await wait_for(env, lambda: len(writes_out(side.peer, far_mark)) == 16, 3000,
                       f"16 writes from {side.name} passing the reads")
        waiting = len(side.ctrl.pending_np)
        env.log.info("side %s: 16 writes crossed with %d of 40 reads still waiting for a grant", side.name, waiting)
        assert waiting, f"side {side.name}: every read had a grant, so no write had to pass a waiting read"
        assert len(side.ctrl.tx_log) == tx_mark, f"TX {side.name} sent while tready was low"

        side.ctrl.sink.pause = False
        side.ctrl.tx_pause(0.3)
        await env.quiesce()
        answers = [tlp for _, tlp in side.ctrl.tx_log[tx_mark:] if tlp.is_completion()]
        assert len(answers) == 40 and all(tlp.status == CplStatus.UR for tlp in answers), \
            f"TX {side.name}: {len(answers)} completions for 40 refused reads"
        assert side.ctrl.grants == 32, f"side {side.name}: {side.ctrl.grants} grants at rest, expected 32"
        refused, = await side.host.bar0_read(REG_CNT_REFUSED)
        assert refused == 40, f"side {side.name}: CNT_REFUSED {refused} after 40 refused reads"
    env.check()
