import cocotb

from tb.model import EVENT_FLR, EVENT_HOT_RESET, EVENT_LINK_DOWN, REG_CONT_DROPPED
from test_cont import (
    after_rearm_traffic, bar0, check_dropped, check_record, clear_record, place_offset, reenumerate, segment_base,
    start, with_context,
)
from test_reads import memory_writes, random_bytes

PLACE = (0, 2)
BASE_OFFSET = 0xA_0000  # above the 64 pages that Traffic writes
PART_DWORDS = 32  # first part of a write split for a far Max_Payload_Size of 128 bytes
KEPT_DWORDS = 46  # split 32 and 14
DROPPED_DWORDS = 38  # split 32 and 6
LATER_DWORDS = 8
QUEUED_CYCLES = 40  # from the RX take of the dropped write's last beat, far past its receive pipeline
CREDIT_CYCLES = 20  # from the event to the posted header credit that lets the kept second part leave
SETTLE_CYCLES = 200  # for anything else from before the event to show on the far TX
RESET_CYCLES = 300
EVENT_NAMES = {EVENT_LINK_DOWN: "link down", EVENT_HOT_RESET: "hot reset", EVENT_FLR: "FLR"}


def first_dword(data):
    return int.from_bytes(data[:4], "little")


class SplitDrop:
    """Host X sends two writes toward Y that Y's Max_Payload_Size of 128 bytes splits in two, while TX Y's
    controller advertises one posted header credit at a time and returns none. The first part of the kept write
    leaves, its second part waits for credit, and the dropped write waits behind it when an event of side X
    comes."""

    def __init__(self, env, near, code):
        self.env = env
        self.near = near
        self.far = near.peer
        self.code = code
        self.what = f"{EVENT_NAMES[code]} of side {near.name}, split writes toward {self.far.name}"
        self.kept_data = random_bytes(env.rng, 4 * KEPT_DWORDS)
        self.dropped_data = random_bytes(env.rng, 4 * DROPPED_DWORDS)
        self.later_data = random_bytes(env.rng, 4 * LATER_DWORDS)
        while first_dword(self.later_data) == first_dword(self.dropped_data):
            self.later_data = random_bytes(env.rng, 4 * LATER_DWORDS)
        self.part_cycle = None  # TX Y takes the kept write's first part
        self.dropped_cycle = None  # RX X takes the dropped write's header

    def offset(self, number):
        return place_offset(PLACE, BASE_OFFSET + 0x1000 * number)

    def translated(self, number):
        return segment_base(self.near, *PLACE) + BASE_OFFSET + 0x1000 * number

    def writes(self, mark):
        """(address, Length) of the writes seen on TX Y since the TX log position mark."""
        return [(tlp.address, tlp.length) for _, tlp in memory_writes(self.far, mark)]

    async def queue_behind_kept_part(self):
        """Both writes queued toward Y, the first part of the first one taken by TX Y and nothing else."""
        env = self.env
        ctrl = self.far.ctrl
        what = self.what
        await env.quiesce()
        ctrl.hold_credits()
        ctrl.set_credits(ph=1)
        mark = len(ctrl.tx_log)

        host = self.near.host
        host.window_write(PLACE[0], self.offset(0), self.kept_data)
        await env.wait_for(lambda: self.writes(mark), 1_000, f"{what}: first part of the kept write on TX {ctrl.name}")
        dropped = host.window_write(PLACE[0], self.offset(1), self.dropped_data)
        await env.wait_for(lambda: getattr(dropped, "rx_end", None) is not None, 1_000,
                           f"{what}: the second write taken on RX {self.near.name}")
        await env.cycles(QUEUED_CYCLES)
        seen = self.writes(mark)
        self.part_cycle = memory_writes(self.far, mark)[0][0]
        self.dropped_cycle = dropped.rx_cycle
        assert seen == [(self.translated(0), PART_DWORDS)], \
            f"{what}: writes {seen} on TX {ctrl.name} with one posted header credit, expected the first part alone"
        return mark

    async def event_and_credit(self, mark):
        """The event, then one more posted header credit: the kept second part leaves and the dropped write never
        does."""
        env = self.env
        ctrl = self.far.ctrl
        what = self.what
        env.log.info("%s: first part on TX %s in cycle %d, second write taken on RX %s in cycle %d, event input in "
                     "cycle %d", what, ctrl.name, self.part_cycle, self.near.name, self.dropped_cycle, env.cycle)
        env.fail({self.near: self.code})
        await env.cycles(CREDIT_CYCLES)
        ctrl.set_credits(ph=1)
        kept = [(self.translated(0), PART_DWORDS), (self.translated(0) + 4 * PART_DWORDS, KEPT_DWORDS - PART_DWORDS)]
        await env.wait_for(lambda: len(self.writes(mark)) >= 2, 1_000, f"{what}: second part of the kept write")
        ctrl.release_credits()
        ctrl.set_credits(ph=32)
        await env.cycles(SETTLE_CYCLES)
        seen = self.writes(mark)
        assert seen == kept, f"{what}: writes {seen} on TX {ctrl.name} after the event, expected both parts of the " \
                             f"kept write {kept} and no part of the dropped one"
        await env.cycles(RESET_CYCLES - SETTLE_CYCLES)
        env.recover(self.near)

    async def rearm(self):
        """The failed host enumerates again, the drop of exactly the one write is counted, and both hosts arm."""
        env = self.env
        live = self.far
        what = self.what
        await reenumerate(env, self.near)
        await check_record(live, self.code, self.near.name, what)
        await env.quiesce()
        # The dropped write had left side X's receive pipeline long before the event, so it is counted
        counted = (await bar0(live, REG_CONT_DROPPED))[0]
        assert counted == 1, f"{what}: CONT_DROPPED {counted}, expected 1 for the dropped write"
        await check_dropped(env, live, what)
        await clear_record(env)
        await env.rearm()

    async def later_write(self):
        """The first write after re-arm leaves TX Y as the model builds it from its own payload."""
        env = self.env
        ctrl = self.far.ctrl
        what = self.what
        mark = len(ctrl.tx_log)
        self.near.host.window_write(PLACE[0], self.offset(2), self.later_data)
        predicted = env.scoreboard.posted[ctrl.name][-1]
        assert predicted.address == self.translated(2), \
            f"{what}: the model's last write toward {ctrl.name} is {predicted.summary()}, not the later write"
        await env.wait_for(lambda: memory_writes(self.far, mark), 1_000,
                           f"{what}: the write after re-arm on TX {ctrl.name}")
        cycle, seen = memory_writes(self.far, mark)[0]
        env.log.info("%s: write after re-arm on TX %s in cycle %d", what, ctrl.name, cycle)
        own = first_dword(self.later_data)
        stale = first_dword(self.dropped_data)
        carried = first_dword(bytes(seen.data))
        assert seen == predicted, \
            f"{what}: the write after re-arm left TX {ctrl.name} as {seen.summary()} with first payload DW " \
            f"{carried:#010x}, expected {predicted.summary()} with its own {own:#010x} (the dropped write's was " \
            f"{stale:#010x})"


async def split_drop_round(env, near, code):
    case = SplitDrop(env, near, code)
    mark = await case.queue_behind_kept_part()
    await case.event_and_credit(mark)
    await case.rearm()
    await case.later_write()
    await after_rearm_traffic(env, writes=20, reads=6)


async def from_a(dut, seed, code):
    env = await start(dut, seed, watchdog=200_000, mps=(256, 128))
    await split_drop_round(env, env.a, code)


async def from_b(dut, seed, code):
    env = await start(dut, seed, watchdog=200_000, mps=(128, 256))
    await split_drop_round(env, env.b, code)


@cocotb.test()
@with_context
async def test_split_drop_behind_kept_part_hot_reset_a(dut):
    """Side B's Max_Payload_Size is 128 bytes and A's 256, and TX B's controller advertises one posted header
    credit at a time. Host A sends a 46-DW write toward B, whose first part TX B takes, and a 38-DW write that
    waits behind its second part. A hot reset of A drops the second write and counts it, one more credit lets
    the kept second part leave, and after re-arm an 8-DW write from A leaves TX B with its own payload."""
    await from_a(dut, "split_drop_hot_reset_cinnabar", EVENT_HOT_RESET)


@cocotb.test()
@with_context
async def test_split_drop_behind_kept_part_link_down_a(dut):
    """As the hot reset case, with a link down of side A."""
    await from_a(dut, "split_drop_link_down_malachite", EVENT_LINK_DOWN)


@cocotb.test()
@with_context
async def test_split_drop_behind_kept_part_flr_a(dut):
    """As the hot reset case, with an FLR of side A."""
    await from_a(dut, "split_drop_flr_azurite", EVENT_FLR)


@cocotb.test()
@with_context
async def test_split_drop_behind_kept_part_hot_reset_b(dut):
    """The hot reset case with the roles swapped: side A's Max_Payload_Size is 128 bytes, host B sends both
    writes, and B has the hot reset."""
    await from_b(dut, "split_drop_hot_reset_chalcedony", EVENT_HOT_RESET)


@cocotb.test()
@with_context
async def test_split_drop_behind_kept_part_link_down_b(dut):
    """The roles swapped, with a link down of side B."""
    await from_b(dut, "split_drop_link_down_peridot", EVENT_LINK_DOWN)


@cocotb.test()
@with_context
async def test_split_drop_behind_kept_part_flr_b(dut):
    """The roles swapped, with an FLR of side B."""
    await from_b(dut, "split_drop_flr_tourmaline", EVENT_FLR)
