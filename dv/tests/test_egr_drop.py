import cocotb
from cocotb.triggers import RisingEdge

from tb.controller import DEFAULT_CREDITS
from tb.model import EVENT_FLR, EVENT_HOT_RESET, EVENT_LINK_DOWN, MEMORY_WRITES
from test_cont import check_dropped, clear_record, place_offset, reenumerate, segment_base, start, with_context
from test_cont_stall import FILL_CYCLES, STALLED_BEATS, PeerBetweenStall, stall_probe_round

EVENT_NAMES = {EVENT_LINK_DOWN: "link down", EVENT_HOT_RESET: "hot reset", EVENT_FLR: "FLR"}
QUEUE_WRITES = 40  # more writes behind the held one than the P queue toward B holds
ONE_BEAT = 64
SPLIT_PLACE = (0, 2)
SPLIT_OFFSET = 0x9_0000
FIRST_DW = 46  # split at MPS 128 into 32 and 14 DW
SECOND_DW = 38
AFTER_DW = 8
STAGE_CYCLES = 40  # from RX taking a write to the write waiting in the posted stage of the egress
PART_LIMIT = 2_000


# SPLIT WRITE DROPPED BEHIND THE KEPT SECOND PART OF ANOTHER
class SplitBehindSplit:
    """Side B runs at MPS 128 and its controller gives one posted header credit at a time. Host A sends a 46-DW
    write, whose first part TX B takes, and a 38-DW write that waits in B's posted stage behind the second part of
    the first. Side A then fails, TX B gets one more credit and sends that second part, and the second write is
    dropped. After re-arm host A's first write toward B must carry its own payload."""

    def __init__(self, env, code, round_number):
        self.env = env
        self.code = code
        self.base = SPLIT_OFFSET + 0x4000 * round_number
        self.what = f"round {round_number + 1}, {EVENT_NAMES[code]} of side A with a split write behind a split write"

    def offset(self, number):
        return place_offset(SPLIT_PLACE, self.base + 0x1000 * number)

    def translated(self, number):
        return segment_base(self.env.a, *SPLIT_PLACE) + self.base + 0x1000 * number

    def seen(self, address, since):
        return [tlp for _, tlp in self.env.b.ctrl.tx_log[since:]
                if (tlp.fmt, tlp.type) in MEMORY_WRITES and tlp.address == address]

    def payload(self, dwords):
        return bytes(self.env.rng.getrandbits(8) for _ in range(4 * dwords))

    async def run(self):
        env = self.env
        a = env.a
        b = env.b
        what = self.what
        await env.quiesce()
        b.ctrl.set_credits(ph=1)
        b.ctrl.hold_credits()
        mark = len(b.ctrl.tx_log)

        a.host.window_write(0, self.offset(0), self.payload(FIRST_DW))
        await env.wait_for(lambda: self.seen(self.translated(0), mark), PART_LIMIT,
                           f"{what}: first part of the 46-DW write on TX B")
        second = a.host.window_write(0, self.offset(1), self.payload(SECOND_DW))
        await env.wait_for(lambda: getattr(second, "rx_end", None) is not None, PART_LIMIT,
                           f"{what}: 38-DW write taken on RX A")
        await env.cycles(STAGE_CYCLES)
        assert not self.seen(self.translated(0) + 128, mark), f"{what}: second part left without posted credit"

        env.fail({a: self.code})
        await env.cycles(STAGE_CYCLES)
        b.ctrl.set_credits(ph=1)
        await env.wait_for(lambda: self.seen(self.translated(0) + 128, mark), PART_LIMIT,
                           f"{what}: second part of the 46-DW write on TX B after the event")
        b.ctrl.release_credits()
        b.ctrl.set_credits(ph=DEFAULT_CREDITS["ph"])
        await env.cycles(STAGE_CYCLES)
        dropped = self.seen(self.translated(1), mark)
        assert not dropped, f"{what}: the 38-DW write dropped by the event left on TX B"

        env.recover(a)
        await reenumerate(env, a)
        await check_dropped(env, b, what)
        await clear_record(env)
        await env.rearm()

        data = self.payload(AFTER_DW)
        mark = len(b.ctrl.tx_log)
        a.host.window_write(0, self.offset(2), data)
        await env.wait_for(lambda: self.seen(self.translated(2), mark), PART_LIMIT,
                           f"{what}: 8-DW write after re-arm on TX B")
        tlp = self.seen(self.translated(2), mark)[0]
        sent = bytes(tlp.get_data())
        assert sent == data, \
            f"{what}: write after re-arm carried {sent[:4].hex()}..., its own payload is {data[:4].hex()}..."
        await env.quiesce()
        env.check()


@cocotb.test()
@with_context
async def test_split_write_dropped_behind_kept_second_part(dut):
    """A 38-DW write toward B waits in B's posted stage behind the second part of a 46-DW write whose first part TX
    B has taken, at MPS 128 on B. Side A fails by a hot reset, a link down and an FLR in turn. Each time the second
    part is sent, the 38-DW write is dropped and counted, and the first write after re-arm carries its own data."""
    env = await start(dut, "split_behind_split_garnet", watchdog=300_000, mps=(256, 128))
    for round_number, code in enumerate((EVENT_HOT_RESET, EVENT_LINK_DOWN, EVENT_FLR)):
        await SplitBehindSplit(env, code, round_number).run()


# HEADER WAITING ON A STALLED TX
class HeaderHeldStall(PeerBetweenStall):
    """TX B takes a one-beat write from A whole and then nothing more, so the header of the next write waits on its
    port with that write's payload beat behind it, and the write after it is chosen. The held header is sent once
    the partner resumes, and the chosen write is dropped with the rest."""

    def __init__(self, env, sizes):
        super().__init__(env, [], sizes, held_bytes=ONE_BEAT)

    @property
    def expected_beat(self):
        return "header"

    async def hold_after_first(self):
        ctrl = self.far.ctrl
        bus = ctrl.tx_bus
        edge = RisingEdge(ctrl.clock)
        for _ in range(4_000):
            await edge
            if bus.tvalid.value.binstr == "1" and bus.tready.value.binstr == "1" and bus.tlast.value.binstr == "1":
                ctrl.sink.pause = True
                bus.tready.value = 0
                return
        raise AssertionError(f"TX {ctrl.name} took no whole TLP in 4,000 cycles")

    async def begin(self):
        env = self.env
        far = self.far
        host = self.near.host
        rng = env.rng
        await self.arm_stall()

        stopper = cocotb.start_soon(self.hold_after_first())
        self.first = host.window_write(0, self.offset(0), bytes(rng.getrandbits(8) for _ in range(self.held_bytes)))
        for number, size in enumerate(self.sizes, start=1):
            data = bytes(rng.getrandbits(8) for _ in range(size))
            self.behind.append(host.window_write(0, self.offset(number), data))
        await stopper
        env.model.cont.pending = True
        self.header_cycle = far.ctrl.tx_start
        await self.behind_taken([])


@cocotb.test()
@with_context
async def test_stall_with_header_on_port_and_write_chosen_behind(dut):
    """TX B takes a one-beat write from A whole and then nothing more, so the next write's header waits on its port
    and the one-beat write after it is chosen, with two more behind. The stall event discards the chosen write,
    whose payload beat the trim then drops, and every property bound into the build holds. The write whose header
    waits completes once the partner resumes, and the other three are counted."""
    env = await start(dut, "header_held_chosen_opal", watchdog=200_000)
    what = "TX B held with a write header on its port and a write chosen behind"
    stall = HeaderHeldStall(env, [ONE_BEAT] * 4)
    await stall.arm_event_vector()
    mark = len(env.b.ctrl.tx_log)
    await stall.begin()
    await stall.stalled(what)
    await stall.resume_and_rearm(what, mark, traffic=False)
    await env.quiesce()
    env.check()


# FULL POSTED QUEUE BEHIND A WRITE KEPT ON A STALLED TX
class FillsQueue:
    """The writes behind the held one are more than the P queue toward B holds, so it is full at the stall event."""

    async def behind_taken(self, peers):
        env = self.env
        await env.cycles(FILL_CYCLES)
        taken = sum(1 for tlp in self.behind if getattr(tlp, "rx_end", None) is not None)
        env.log.info("RX A took %d of %d writes toward B before the stall event", taken, len(self.behind))
        assert taken < len(self.behind), f"RX A took all {taken} writes toward B, so the P queue never filled"


class FullBehindLastBeat(FillsQueue, PeerBetweenStall):
    """TX B holds the last beat of a 256-byte write from A, with the next write chosen behind it."""

    def __init__(self, env, sizes):
        super().__init__(env, [], sizes, beats_taken=STALLED_BEATS - 1)


class FullBehindHeader(FillsQueue, HeaderHeldStall):
    pass


@cocotb.test()
@with_context
async def test_stall_with_full_queue_behind_writes_kept_on_tx(dut):
    """TX B holds the last beat of a 256-byte write from A with the next write chosen behind it, and 40 writes
    toward B fill the P queue, first of 1 to 16 DW and then of 16 DW. A third round holds the header of a write on
    the port instead, with a one-beat write chosen behind it. The stall event drops the queued writes without
    waiting for the writes left on TX B, so RX A takes the rest, 300 one-DW writes sent while contained and the
    BAR0 read behind them while TX B stays stopped. The writes left on TX B complete once the partner resumes, and
    every other write is counted."""
    env = await start(dut, "full_behind_kept_topaz", watchdog=300_000)
    rounds = (("a write chosen behind the last beat and writes of 1 to 16 DW",
               FullBehindLastBeat(env, [4 * env.rng.randint(1, 16) for _ in range(QUEUE_WRITES)])),
              ("a write chosen behind the last beat and one-beat writes",
               FullBehindLastBeat(env, [ONE_BEAT] * QUEUE_WRITES)),
              ("a write header on the port and one-beat writes",
               FullBehindHeader(env, [ONE_BEAT] * QUEUE_WRITES)))
    for name, stall in rounds:
        await stall_probe_round(env, f"TX B held with {name} behind", stall)
    await env.quiesce()
    env.check()
