import cocotb

from test_cont import place_offset, segment_base, start, with_context
from test_cont_hunt import presented_round
from test_cont_stall import (
    CHOSEN_FILL_WRITES, ONE_BEAT_BYTES, PLACE, STALLED_BYTES, FullQueueBehind, PeerBetweenStall, small_sizes,
    stall_probe_round,
)

LEAD_OFFSET = 0xB_0000  # apart from the numbered writes of the stall
FULL_QUEUE_STALL_US = 1


# A WRITE HEADER WAITING ON THE STALLED PORT
# These tests have a module of their own because a property that fails ends the simulation before the results
# file is written, which leaves every test of the module without a result
class HeaderOnPortStall(PeerBetweenStall):
    """TX B takes a 64-byte write from A whole and then holds tready low, so the header of the next write is
    presented and not taken, and the first of the writes behind it is chosen to follow. That header has begun, so
    its write is sent whole once the partner resumes. The beat on the port is not the last of its TLP, so the
    chosen write is dropped with the rest."""

    def __init__(self, env, sizes, held_bytes):
        super().__init__(env, [], sizes, held_bytes=held_bytes, beats_taken=0)

    @property
    def expected_beat(self):
        return "header"

    @property
    def sent(self):
        return [0]

    async def begin(self):
        env = self.env
        far = self.far
        host = self.near.host
        rng = env.rng
        await self.arm_stall()

        mark = len(far.ctrl.tx_log)
        stopper = cocotb.start_soon(far.ctrl.hold_tx_after_tlp("the 64-byte write"))
        host.window_write(0, place_offset(PLACE, LEAD_OFFSET), bytes(rng.getrandbits(8) for _ in range(ONE_BEAT_BYTES)))
        self.first = host.window_write(0, self.offset(0), bytes(rng.getrandbits(8) for _ in range(self.held_bytes)))
        await self.send_behind(1)
        await stopper
        env.model.cont.pending = True
        self.header_cycle = far.ctrl.tx_start
        done = [tlp.address for _, tlp in far.ctrl.tx_log[mark:]]
        assert done == [segment_base(self.near, *PLACE) + LEAD_OFFSET], \
            f"TX {far.name} completed TLPs at {[hex(address) for address in done]} before it stopped, expected the " \
            f"64-byte write alone"
        await env.wait_for(lambda: far.ctrl.tx_bus.tvalid.value.binstr == "1", 200,
                           f"the header of the held write presented on TX {far.name}")
        await self.behind_taken([])


class HeaderOnPortFullQueueStall(FullQueueBehind, HeaderOnPortStall):
    """The header on the port as above, with more writes behind it than the P queue toward B holds."""

    def __init__(self, env, microseconds, sizes, held_bytes):
        super().__init__(env, sizes, held_bytes)
        self.microseconds = microseconds


async def header_on_port_round(env, what, stall):
    await stall_probe_round(env, what, stall)
    await env.quiesce()
    env.check()


@cocotb.test()
@with_context
async def test_stall_with_write_header_on_port_and_write_chosen_behind(dut):
    """TX B takes a 64-byte write from A and then holds tready low, with the header of a 256-byte write presented
    and not taken and the first of four one-beat writes behind it chosen to follow. The stall event comes within
    STALL_TIMEOUT of 2 us plus 1 us of the last header taken and no property fails. Host A's 300 one-DW writes sent
    while contained and its BAR0 read behind them complete while TX B stays stopped. Once the partner resumes, the
    256-byte write is sent whole, and the four writes behind it and the 300 are counted."""
    env = await start(dut, "stall_header_on_port_sunstone", watchdog=200_000)
    stall = HeaderOnPortStall(env, small_sizes(env), STALLED_BYTES)
    await header_on_port_round(env, "TX B stopped with a 256-byte write header on its port", stall)


@cocotb.test()
@with_context
async def test_stall_with_write_header_on_port_and_full_queue(dut):
    """STALL_TIMEOUT is 1 us. TX B takes a 64-byte write from A and then holds tready low, with the header of a
    256-byte write presented and not taken, and host A sends 40 writes of 1 to 16 DW toward B behind it, the
    first of them chosen to follow and more than the P queue holds. From the stall event on RX A takes the rest of
    them, and host A's 300 one-DW writes sent while contained and its BAR0 read behind them complete while TX B
    stays stopped. Once the partner resumes, the 256-byte write is sent whole and nothing behind it, and the 40
    writes and the 300 are counted."""
    what = "TX B stopped with a 256-byte write header on its port and the P queue full"
    env = await start(dut, "stall_header_full_queue_tanzanite", watchdog=200_000)
    sizes = [4 * env.rng.randint(1, 16) for _ in range(CHOSEN_FILL_WRITES)]
    stall = HeaderOnPortFullQueueStall(env, FULL_QUEUE_STALL_US, sizes, STALLED_BYTES)
    await header_on_port_round(env, what, stall)


@cocotb.test()
@with_context
async def test_stall_with_one_beat_write_header_on_port_and_write_chosen_behind(dut):
    """As the first test with a 64-byte write, a header and one payload beat, whose header waits on the port."""
    env = await start(dut, "stall_short_header_on_port_labradorite", watchdog=200_000)
    stall = HeaderOnPortStall(env, small_sizes(env), ONE_BEAT_BYTES)
    await header_on_port_round(env, "TX B stopped with a 64-byte write header on its port", stall)


@cocotb.test()
@with_context
async def test_stall_one_dw_write_presented_on_port(dut):
    """TX B holds tready low with nothing on its port, and host A then sends a one-DW write toward B, whose header
    is presented and not taken, with four writes of 1 to 64 DW behind it. The stall event comes in its window, the
    live host's reads are answered with CA, and its writes sent while contained and its BAR0 read behind them
    complete while TX B stays stopped. Once the partner resumes, the presented write is sent and the four writes
    behind it are counted. The same follows with the roles swapped."""
    env = await start(dut, "hunt_presented_merlin", watchdog=300_000)
    await presented_round(env, env.b, 4, 4, "one-DW write presented on TX B")
    await presented_round(env, env.a, 4, 4, "one-DW write presented on TX A")
    env.check()
