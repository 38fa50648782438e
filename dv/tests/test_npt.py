import cocotb
from cocotb.triggers import FallingEdge
from cocotbext.pcie.core.tlp import CplStatus, TlpType
from cocotbext.pcie.core.utils import PcieId

from tb.npt_env import FAR_COMPLETER_ID, NptEnv, Response, bit
from tb.npt_model import (
    ANSWER_DATA, ANSWER_SYNTH, ANSWER_UR, CYCLES_PER_US, FULL_TAGS, Part, built_sizes, completion, timeout_ceiling,
)
from tb.npt_tracker import CheckFailure, UNEXPECTED

MAKE_TARGET = "make test MODULE=test_npt"
LOAD_CYCLES = 20  # from a new T on i_timeout_us to the first piece timed with it
FIRST_ENABLES = (0xF, 0xE, 0xC, 0x8)
LAST_ENABLES = (0xF, 0x7, 0x3, 0x1)
CONFIGS = [(mrrs, mps) for mrrs in (0, 1, 2) for mps in (0, 1)]  # far MRRS code, near MPS code
PAGE = 0x7_3000_0000


def too_few_tags(test, tags=1, short_tags=1, reason=""):
    """Skip a test on a unit built with fewer tags than it needs, and print why.

    Every piece of a read holds its tag until the read is answered, so a read of more pieces than the unit has tags
    never finishes."""
    built, built_short = built_sizes()
    if built >= tags and built_short >= short_tags:
        return False
    need = f"{tags} tags" if built < tags else f"{short_tags} tags with far Extended Tag off"
    print(f"skip {test}: the unit has {built} tags, {built_short} with far Extended Tag off, and the test needs "
          f"{need}, because {reason}")
    return True


async def start(dut, seed, watchdog, **settings):
    env = NptEnv(dut, seed, watchdog, **settings)
    await env.reset()
    return env


def random_enables(rng, length):
    if length == 1:
        return rng.randrange(16), 0
    return rng.choice(FIRST_ENABLES), rng.choice(LAST_ENABLES)


def random_read(env, max_dw=1024, page=None):
    rng = env.rng
    length = rng.randint(1, max_dw)
    offset = rng.randrange(0, 1024 - length + 1)
    base = PAGE + 0x1000 * (rng.randrange(64) if page is None else page)
    first_be, last_be = random_enables(rng, length)
    return env.read(base + 4 * offset, length, first_be, last_be)


def quarantine_cycles(timeout_us):
    return 2 * timeout_ceiling(timeout_us) + 64


def report(env, text):
    env.log.info("RESULT %s (%s)", text, MAKE_TARGET)


async def wait_for_starts(env, pieces, limit, what):
    await env.wait_for(lambda: all(piece.start_cycle is not None for piece in pieces), limit, what)


# SIZES, OFFSETS AND BYTE ENABLES
@cocotb.test()
async def test_read_sizes_offsets_and_byte_enables(dut):
    """Sizes of 1 to 128 DW at the DW offsets of a 512-byte block and varied byte enables, at each far MRRS and near MPS."""
    env = await start(dut, "sizes_juniper", watchdog=3_000_000)
    rng = env.rng
    total = 0
    single = 0
    for number, (mrrs, mps) in enumerate(CONFIGS):
        env.configure(mrrs=mrrs, near_mps=mps, far_mps=rng.randrange(2))
        # Every offset for every size in the first configuration. The others take every eighth offset, starting
        # from one that moves with the size, so each of them still meets every size and every offset.
        for size in range(1, 129):
            offsets = range(128) if number == 0 else range((size + number) % 8, 128, 8)
            for offset in offsets:
                block = rng.randrange(0, (1024 - offset - size) // 128 + 1)
                first_be, last_be = random_enables(rng, size)
                if size == 1:
                    first_be = single % 16
                    single += 1
                env.read(PAGE + 0x1000 * rng.randrange(16) + 512 * block + 4 * offset, size, first_be, last_be)
                total += 1
            if len(env.egress.queue) > 256:
                await env.wait_for(lambda: len(env.egress.queue) < 64, 100_000, "NP queue below 64 reads")
        await env.drain(limit=200_000)
        env.log.info("MRRS code %d, near MPS code %d: %d reads so far", mrrs, mps, total)
    env.finish()


@cocotb.test(skip=too_few_tags("test_four_kilobyte_reads", tags=32, reason="a 4 KB read at far MRRS 128 is 32 pieces"))
async def test_four_kilobyte_reads(dut):
    """4 KB reads at each far MRRS and near MPS, four at a time, with partial first and last DW."""
    env = await start(dut, "pages_tamarind", watchdog=400_000)
    for mrrs, mps in CONFIGS:
        env.configure(mrrs=mrrs, near_mps=mps)
        for first_be, last_be in ((0xF, 0xF), (0xE, 0x7), (0x8, 0x1), (0xC, 0x3)):
            for page in range(2):
                env.read(PAGE + 0x1000 * page, 1024, first_be, last_be)
        await env.drain(limit=60_000)
    await env.all_tags_usable()


# INTERLEAVING
@cocotb.test(skip=too_few_tags("test_interleaved_completions_64_byte_splits", tags=32,
                               reason="reads of up to 4 KB at far MRRS 128 are up to 32 pieces"))
async def test_interleaved_completions_64_byte_splits(dut):
    """Random reads with far completions cut at every 64-byte boundary, in random order across tags."""
    env = await start(dut, "interleave_saffron", watchdog=1_200_000)
    env.backpressure(issue=0.9, cpl_gap=0.2, near_pop=0.7, near_tx=0.7, queue_delay=(0, 12))
    env.far.policy = lambda piece: Response(rcb=64, merge=False, latency=(4, 120), spacing=(0, 30))
    for mrrs in (0, 1, 2):
        env.configure(mrrs=mrrs, near_mps=env.rng.randrange(2), far_mps=env.rng.randrange(2))
        for _ in range(250):
            random_read(env, max_dw=env.rng.choice((16, 128, 1024)))
        await env.drain(limit=300_000)
    await env.all_tags_usable()


# TAG LIMITS
async def fill_every_tag(env, count):
    env.far.policy = lambda piece: Response(hold=True)
    reads = [random_read(env, max_dw=512) for _ in range(3 * count)]
    await env.wait_for(lambda: sum(1 for tag in range(env.tags) if env.tracker.holders.get(tag) is not None)
                       >= count, 20_000, f"{count} tags held")
    await env.cycles(64)
    held = {tag for tag, piece in env.tracker.holders.items() if piece is not None}
    if len(held) != count or max(held) >= count:
        env.tracker.fail(f"{len(held)} tags in use, highest {max(held)}, expected exactly tags 0 to {count - 1}")
    for _ in range(200):
        if bit(env.dut.o_tag_ready):
            env.tracker.fail(f"o_tag_ready with all {count} tags held")
            break
        await env.cycles(1)
    return reads


@cocotb.test(skip=too_few_tags("test_all_tags_busy_and_reused", tags=17,
                               reason="reads of up to 2 KB at far MRRS 128 are up to 17 pieces"))
async def test_all_tags_busy_and_reused(dut):
    """A piece held on every tag (128 at the full size), no tag ready while they are, then every tag reused."""
    env = await start(dut, "tags_cobalt", watchdog=300_000, mrrs=0)
    await fill_every_tag(env, env.tags)
    env.far.policy = lambda piece: Response()
    for step in range(4):
        env.far.release(lambda piece: piece.tag % 4 == step)
        await env.cycles(300)
    await env.drain(limit=100_000)
    await env.all_tags_usable()


@cocotb.test(skip=too_few_tags("test_far_extended_tag_off_uses_32_tags", short_tags=9,
                               reason="reads of up to 2 KB at far MRRS 256 are up to 9 pieces"))
async def test_far_extended_tag_off_uses_32_tags(dut):
    """With far Extended Tag clear only the tags below SHORT_TAGS (32 at the full size) are used, all held at once."""
    env = await start(dut, "short_tags_ember", watchdog=300_000, mrrs=1, ext_tag=False)
    await fill_every_tag(env, env.short_tags)
    env.far.policy = lambda piece: Response()
    env.far.release()
    for _ in range(300):
        random_read(env, max_dw=256)
    await env.drain(limit=100_000)
    await env.all_tags_usable()


# POISON
@cocotb.test(skip=too_few_tags("test_poisoned_completion_sets_ep_on_every_answer", tags=17,
                               reason="reads of up to 2 KB at far MRRS 128 are up to 17 pieces"))
async def test_poisoned_completion_sets_ep_on_every_answer(dut):
    """A poisoned far completion on any part of any piece gives EP on every completion of the answer."""
    env = await start(dut, "poison_hemlock", watchdog=300_000, mrrs=0, near_mps=0)
    rng = env.rng
    chosen = {}

    def policy(piece):
        poison = chosen.get(piece.read.serial)
        if poison is not None and poison[0] == piece.index:
            return Response(rcb=64, merge=False, poison={poison[1]})
        return Response()

    env.far.policy = policy
    for _ in range(200):
        read = random_read(env, max_dw=512)
        if rng.random() < 0.5:
            index = rng.randrange(len(read.pieces))
            chosen[read.serial] = (index, rng.randrange(3))
    await env.drain(limit=100_000)
    poisoned = sum(1 for read in env.tracker.reads if read.poisoned)
    if poisoned < 50:
        raise CheckFailure(f"only {poisoned} reads were poisoned, the test needs at least 50")
    env.finish()


# FAR ERRORS
@cocotb.test(skip=too_few_tags("test_far_ur_and_ca_on_one_piece", tags=32,
                               reason="reads of up to 4 KB at far MRRS 128 are up to 32 pieces"))
async def test_far_ur_and_ca_on_one_piece(dut):
    """UR or CA on the first, a middle or the last piece of a read: one answer, the rest dropped or abandoned."""
    env = await start(dut, "refusal_basalt", watchdog=600_000, mrrs=0, timeout_us=7)
    plan = {}

    def policy(piece):
        entry = plan.get(piece.read.serial)
        if entry is not None and entry[0] == piece.index:
            kind = entry[1]
            if kind.endswith("_after") and piece.first_byte // 64 == piece.last_byte // 64:
                kind = kind[:2]
            return Response(kind=kind, rcb=64, merge=False, latency=(4, 20))
        return Response(latency=(20, 200))

    env.far.policy = policy
    env.backpressure(issue=0.3)
    for number in range(160):
        read = random_read(env, max_dw=1024)
        count = len(read.pieces)
        position = (0, count // 2, count - 1)[number % 3]
        plan[read.serial] = (position, ("ur", "ca", "ur_after", "ca_after")[number % 4])
    await env.drain(limit=400_000)
    kinds = env.tracker.stats
    if kinds["answers UR"] + kinds["answers CA"] != 160:
        raise CheckFailure(f"{kinds['answers UR']} UR and {kinds['answers CA']} CA answers for 160 refused reads")
    if kinds["abandons"] == 0 or kinds["parts orphan drop"] == 0:
        raise CheckFailure(f"scenario not reached: {kinds['abandons']} abandons, "
                           f"{kinds['parts orphan drop']} orphan completions")
    await env.all_tags_usable()


# UNEXPECTED COMPLETIONS
def bad_completions(env, piece, idle_tag):
    """Completions that the checks must refuse for a piece expecting its first byte."""
    parts = []

    def variant(note, change, data=True, status=CplStatus.SC):
        part = completion(piece, env.far_id, FAR_COMPLETER_ID, piece.first_byte,
                          min(piece.last_byte, piece.first_byte | 0x3F), status=status, data=data)
        change(part.tlp)
        part = Part(part.tlp, None, note)
        parts.append(part)

    def set_field(name, value):
        return lambda tlp: setattr(tlp, name, value)

    variant("idle tag", set_field("tag", idle_tag))
    variant("wrong requester ID", set_field("requester_id", PcieId.from_int(env.far_id ^ 0x0100)))
    variant("wrong lower address", set_field("lower_address", (piece.first_byte + 4) & 0x7F))
    variant("wrong byte count", set_field("byte_count", piece.bytes - 1 if piece.bytes > 1 else 2))
    variant("byte count too large", set_field("byte_count", piece.bytes + 4))
    variant("Cpl with status SC", lambda tlp: None, data=False)
    variant("CplD with status UR", lambda tlp: None, status=CplStatus.UR)
    variant("CplLk with status UR", set_field("fmt_type", TlpType.CPL_LOCKED), data=False, status=CplStatus.UR)
    variant("CplDLk with status SC", set_field("fmt_type", TlpType.CPL_LOCKED_DATA))
    variant("Cpl with status CRS", lambda tlp: None, data=False, status=CplStatus.CRS)
    for status in (3, 5, 6, 7):
        variant(f"Cpl with reserved status {status}", set_field("status", status), data=False)
    variant("CplD with reserved status 5", set_field("status", 5))
    variant("tag8 set", set_field("tag", piece.tag | 0x100))
    variant("tag9 set", set_field("tag", piece.tag | 0x200))
    variant("8-bit tag of 128 or more", set_field("tag", piece.tag | 0x80))
    if env.tags < FULL_TAGS:
        variant(f"tag of {env.tags} or more, past the tags of the unit", set_field("tag", piece.tag | env.tags))
    return parts


@cocotb.test()
async def test_unexpected_completions_logged(dut):
    """Every kind of unexpected completion is dropped, logged once with its header, and leaves its piece waiting."""
    env = await start(dut, "strays_garnet", watchdog=300_000, mrrs=0, timeout_us=7)
    env.backpressure(cpl_gap=0.0)
    env.far.policy = lambda piece: Response(hold=True)
    rng = env.rng
    for round_number in range(6):
        read = env.read(PAGE + 0x100 * rng.randrange(8) + 4 * rng.randrange(8), 64 + rng.randrange(64),
                        rng.choice(FIRST_ENABLES), rng.choice(LAST_ENABLES))
        await wait_for_starts(env, read.pieces, 2000, "pieces started")
        used = {tag for tag, holder in env.tracker.holders.items() if holder is not None}
        idle = max(set(range(env.tags)) - used)
        target = read.pieces[0]
        strays = bad_completions(env, target, idle)
        for part in strays:
            env.far.inject(part)
        await env.wait_for(lambda: all(part.cycle is not None for part in strays), 2000, "stray completions sent")
        wrong = [part.describe() for part in strays if part.outcome != UNEXPECTED]
        if wrong:
            raise CheckFailure(f"testbench classified stray completions as not unexpected: {wrong}")

        # a duplicate after the whole piece has arrived is unexpected too
        env.far.release(lambda piece: piece is target)
        await env.wait_for(lambda: target.complete_cycle is not None, 2000, "first piece complete")
        if len(read.pieces) > 1:
            duplicate = completion(target, env.far_id, FAR_COMPLETER_ID, target.first_byte,
                                   min(target.last_byte, target.first_byte | 0x3F))
            env.far.inject(Part(duplicate.tlp, None, "after the last part"))
            await env.cycles(40)
        env.far.release()
        await env.drain(limit=20_000)
        if read.kind != ANSWER_DATA:
            raise CheckFailure(f"round {round_number}: {read.label()} was not answered with its data")
    env.log.info("unexpected completions logged: %d", env.tracker.stats["unexpected logged"])
    await env.all_tags_usable()


# COMPLETION TIMEOUT
async def timeout_scenarios(env, timeout_us):
    """Reads that time out: unanswered, one piece of several missing, a piece half answered, pieces unissued."""
    rng = env.rng
    modes = {}

    def policy(piece):
        mode = modes.get(piece.read.serial)
        if mode == "silent" or (mode == "middle" and piece.index == 1) or (mode == "unissued" and piece.index == 0):
            return Response(kind="none")
        if mode == "half" and piece.index == 0:
            return Response(rcb=64, merge=False, latency=(4, 10), spacing=(0, 0), count=1)
        return Response(latency=(4, 60))

    env.far.policy = policy
    blocked = set()
    env.egress.gate = lambda piece, cycle: piece.read.serial not in blocked or piece.index == 0
    reads = []
    for mode in ("silent", "middle", "half", "unissued", "silent", "middle"):
        read = env.read(PAGE + 0x1000 * rng.randrange(16) + 4 * rng.randrange(16), 96 + rng.randrange(160),
                        rng.choice(FIRST_ENABLES), rng.choice(LAST_ENABLES))
        modes[read.serial] = mode
        if mode == "unissued":
            blocked.add(read.serial)
        reads.append(read)
        await env.cycles(rng.randrange(40))
    await env.drain(limit=3 * timeout_ceiling(timeout_us) + 20_000)
    env.egress.gate = None
    for read in reads:
        if read.kind != ANSWER_SYNTH:
            raise CheckFailure(f"{read.label()} ({modes[read.serial]}) was answered with kind {read.kind}, "
                               "expected a synthesized answer")
    unissued = [read for read in reads if modes[read.serial] == "unissued"]
    if any(read.abandon_cycle is None for read in unissued):
        raise CheckFailure("no o_np_abandon for a read that timed out with pieces unissued")
    return reads


@cocotb.test()
async def test_completion_timeout_1us(dut):
    """T = 1 us: no timeout before T, every one by T + T/8, Completer Abort then all-ones answers."""
    env = await start(dut, "timeout_quartz", watchdog=400_000, mrrs=0, timeout_us=1)
    for all_ones in (False, True):
        env.configure(all_ones=all_ones)
        await timeout_scenarios(env, 1)
    await env.cycles(quarantine_cycles(1))
    await env.all_tags_usable()


@cocotb.test()
async def test_completion_timeout_7us(dut):
    """T = 7 us, all-ones answers then Completer Aborts, at near MPS 128."""
    env = await start(dut, "timeout_obsidian", watchdog=600_000, mrrs=0, timeout_us=7, near_mps=0)
    for all_ones in (True, False):
        env.configure(all_ones=all_ones)
        await timeout_scenarios(env, 7)
    await env.cycles(quarantine_cycles(7))
    await env.all_tags_usable()


@cocotb.test()
async def test_completion_timeout_10us(dut):
    """T = 10 us, the same cases at far MRRS 256."""
    env = await start(dut, "timeout_larch", watchdog=600_000, mrrs=1, timeout_us=10)
    await timeout_scenarios(env, 10)
    await env.cycles(quarantine_cycles(10))
    await env.all_tags_usable()


@cocotb.test()
async def test_timeout_value_taken_when_piece_starts(dut):
    """A change of T applies to pieces started after it, not to those already out."""
    env = await start(dut, "timeout_dahlia", watchdog=200_000, mrrs=2, timeout_us=7)
    env.far.policy = lambda piece: Response(kind="none")
    long = env.read(PAGE, 16)
    await wait_for_starts(env, long.pieces, 1000, "first read started")
    env.configure(timeout_us=1)
    short = env.read(PAGE + 0x1000, 16)
    await wait_for_starts(env, short.pieces, 1000, "second read started")
    await env.wait_for(lambda: short.desc_cycle is not None, 2 * timeout_ceiling(1), "timeout of the T = 1 us read")
    if long.desc_cycle is not None:
        raise CheckFailure("the read started with T = 7 us timed out with the later T = 1 us")
    await env.drain(limit=2 * timeout_ceiling(7))
    env.finish()


@cocotb.test()
async def test_third_value_with_only_quarantined_tags(dut):
    """Reads the far side never answers, at T = 2 us and then T = 1 us. Once only their tags are held, in
    quarantine, T = 3 us times the next read, and each quarantined tag still comes back within its own T."""
    env = await start(dut, "quarantine_heron", watchdog=200_000, mrrs=2, timeout_us=2)
    env.backpressure(issue=1.0, cpl_gap=0.0, near_pop=1.0, near_tx=1.0, queue_delay=(0, 0))
    silent = []
    env.far.policy = lambda piece: Response(kind="none" if piece.read in silent else "data", hold=True)
    timed = {}  # read -> T of its piece
    for timeout_us, page in ((2, 0), (1, 1)):
        env.configure(timeout_us=timeout_us)
        await env.cycles(LOAD_CYCLES)
        read = env.read(PAGE + 0x1000 * page, 2)
        silent.append(read)
        timed[read] = timeout_us
        await env.wait_for(lambda: read.desc_cycle is not None, 2 * timeout_ceiling(timeout_us),
                           f"timeout of the T = {timeout_us} us read")
    env.configure(timeout_us=3)
    await env.cycles(LOAD_CYCLES)
    third = env.read(PAGE + 0x2000, 2)
    silent.append(third)
    await wait_for_starts(env, third.pieces, 100, "the T = 3 us read started")

    # Every other tag held, so the next two reads can only get the quarantined tags
    fillers = [env.read(PAGE + 0x3000 + 4 * n, 1) for n in range(env.tags - 3)]
    await wait_for_starts(env, [read.pieces[0] for read in fillers], 2000, "every free tag held")
    waiting = [env.read(PAGE + 0x800 + 4 * n, 1) for n in range(2)]
    await env.wait_for(lambda: all(read.pieces[0].issue_cycle is not None for read in waiting),
                       2 * timeout_ceiling(2) + 100, "both quarantined tags back")
    by_tag = {read.pieces[0].tag: read for read in timed}
    for read in waiting:
        piece = read.pieces[0]
        old = by_tag.get(piece.tag)
        if old is None:
            raise CheckFailure(f"a read waiting for a tag got tag {piece.tag}, which was not in quarantine")
        back = piece.issue_cycle - old.pieces[0].start_cycle
        limit = 2 * timeout_ceiling(timed[old]) + 64
        env.log.info("tag %d timed with T = %d us: timeout descriptor %d cycles after its start, back after %d",
                     piece.tag, timed[old], old.desc_cycle - old.pieces[0].start_cycle, back)
        if back > limit:
            raise CheckFailure(f"tag {piece.tag}, timed with T = {timed[old]} us, came back {back} cycles after "
                               f"its piece started, later than 2 (T + T/8) = {2 * timeout_ceiling(timed[old])} "
                               "cycles and a margin of 64 (interface specification, Completion timeout)")
    await wait_for_starts(env, [read.pieces[0] for read in waiting], 100, "the waiting reads started")
    env.far.release()
    await env.wait_for(lambda: third.desc_cycle is not None, 2 * timeout_ceiling(3), "timeout of the T = 3 us read")
    elapsed = third.desc_cycle - third.pieces[0].start_cycle
    env.log.info("T = 3 us read: timeout descriptor %d cycles after its start", elapsed)
    if elapsed <= 3 * CYCLES_PER_US:
        raise CheckFailure(f"the read sent after T = 3 us was written timed out after {elapsed} cycles, not more "
                           "than T (interface specification, Completion timeout)")
    await env.drain(limit=4000)
    await env.cycles(quarantine_cycles(3))
    await env.all_tags_usable()


@cocotb.test()
async def test_far_pending_while_pieces_outstanding(dut):
    """o_far_pending is low with nothing sent, high from a piece's start on TX until its last part is written or
    it times out, and low again while its tag is in quarantine."""
    env = await start(dut, "pending_wren", watchdog=100_000, mrrs=2, timeout_us=1)
    env.backpressure(issue=1.0, cpl_gap=0.0, near_pop=1.0, near_tx=1.0, queue_delay=(0, 0))
    seen = {}

    async def watch():
        while True:
            await FallingEdge(dut.i_clk)
            seen[env.cycle] = bit(dut.o_far_pending)

    watcher = cocotb.start_soon(watch())
    await env.cycles(20)
    silent = []
    env.far.policy = lambda piece: Response(kind="none" if piece.read in silent else "data", hold=True)
    held = env.read(PAGE, 256)  # two pieces of 512 bytes
    await wait_for_starts(env, held.pieces, 200, "both pieces started")
    await env.cycles(100)
    env.far.release()
    await env.wait_for(lambda: held.desc_cycle is not None, 400, "the answer of the held read")
    await env.cycles(50)
    lone = env.read(PAGE + 0x1000, 2)
    silent.append(lone)
    await env.wait_for(lambda: lone.desc_cycle is not None, 2 * timeout_ceiling(1), "the timeout of the silent read")
    await env.cycles(400)  # its tag is in quarantine all along
    watcher.kill()

    # Expected level from the tracker's record of the pieces, with a few cycles of latency allowed at each edge
    settle = 4
    spans = [(held.pieces[0].start_cycle, held.desc_cycle), (lone.pieces[0].start_cycle, lone.desc_cycle)]
    wrong = []
    for cycle, level in sorted(seen.items()):
        inside = any(begin + settle <= cycle <= end - settle for begin, end in spans)
        outside = all(cycle < begin or cycle > end + settle for begin, end in spans)
        if (inside and not level) or (outside and level):
            wrong.append((cycle, level))
    env.log.info("pieces outstanding from cycle %d to %d and %d to %d (descriptors)",
                 spans[0][0], spans[0][1], spans[1][0], spans[1][1])
    if wrong:
        raise CheckFailure(f"o_far_pending wrong in {len(wrong)} cycles, first (cycle, level): {wrong[:4]}")
    await env.drain(limit=1000)
    env.finish()


@cocotb.test()
async def test_late_completion_dropped_in_quarantine(dut):
    """A completion after its piece timed out is dropped and logged, and one for an orphaned piece is dropped silently."""
    env = await start(dut, "quarantine_slate", watchdog=400_000, mrrs=0, timeout_us=1)
    env.far.policy = lambda piece: Response(hold=True)
    for timeout_us in (1, 7):
        env.configure(timeout_us=timeout_us)
        floor = timeout_us * CYCLES_PER_US
        single = env.read(PAGE + 0x40, 8)
        double = env.read(PAGE + 0x2000, 64)  # two pieces of 128 bytes
        gate_open = [False]
        env.egress.gate = lambda piece, cycle: piece.read is not double or piece.index == 0 or gate_open[0]
        await wait_for_starts(env, single.pieces + double.pieces[:1], 1000, "first pieces started")
        await env.cycles(floor // 2)
        gate_open[0] = True
        await wait_for_starts(env, double.pieces, 1000, "second piece started")
        await env.wait_for(lambda: single.desc_cycle is not None and double.desc_cycle is not None,
                           2 * timeout_ceiling(timeout_us), "both timeouts")
        await env.cycles(20)
        # quarantine: the late completion of each timed-out piece, and the orphan's own completion
        env.far.release(lambda piece: piece is single.pieces[0] or piece is double.pieces[1])
        await env.cycles(200)
        env.far.release(lambda piece: piece is double.pieces[0])
        await env.drain(limit=4 * timeout_ceiling(timeout_us))
        env.egress.gate = None
    if env.tracker.stats["unexpected logged"] != 4 or env.tracker.stats["parts orphan drop"] < 2:
        raise CheckFailure(f"{env.tracker.stats['unexpected logged']} late completions logged (expected 4), "
                           f"{env.tracker.stats['parts orphan drop']} orphan completions dropped")
    await env.cycles(quarantine_cycles(7))
    await env.all_tags_usable()


@cocotb.test()
async def test_quarantine_ends_within_window(dut):
    """A timed-out tag comes back more than T and at most T + T/8 after its timeout, with every other tag held."""
    env = await start(dut, "quarantine_pewter", watchdog=200_000, mrrs=2)
    env.backpressure(issue=1.0, cpl_gap=0.0, near_pop=1.0, near_tx=1.0, queue_delay=(0, 0))
    for timeout_us in (1, 7):
        env.configure(timeout_us=timeout_us)
        silent = env.read(PAGE, 1)
        env.far.policy = lambda piece: Response(kind="none" if piece.read is silent else "data", hold=True)
        others = [env.read(PAGE + 4 * n, 1) for n in range(1, env.tags)]
        await wait_for_starts(env, [read.pieces[0] for read in others + [silent]], 2000, "every tag held")
        waiting = env.read(PAGE + 0x800, 1)
        start_cycle = silent.pieces[0].start_cycle
        limit = 2 * timeout_ceiling(timeout_us) + 64
        await env.wait_for(lambda: waiting.pieces[0].issue_cycle is not None, limit + 100, "the quarantined tag back")
        back = waiting.pieces[0].issue_cycle - start_cycle
        env.log.info("T = %d us: timeout descriptor %d cycles after the start, tag %d back after %d cycles",
                     timeout_us, silent.desc_cycle - start_cycle, silent.pieces[0].tag, back)
        if waiting.pieces[0].tag != silent.pieces[0].tag:
            raise CheckFailure(f"the read waiting for a tag got tag {waiting.pieces[0].tag}, not the quarantined "
                               f"tag {silent.pieces[0].tag}")
        if back > limit:
            raise CheckFailure(f"tag {silent.pieces[0].tag} came back {back} cycles after its piece started, later "
                               f"than 2 (T + T/8) = {2 * timeout_ceiling(timeout_us)} cycles and a margin of 64 "
                               "(interface specification, Completion timeout)")
        env.far.policy = lambda piece: Response()
        await wait_for_starts(env, waiting.pieces, 100, "the waiting read started")
        env.far.release()
        await env.drain(limit=4000)
    env.finish()


@cocotb.test()
async def test_aborted_part_waits_for_timeout(dut):
    """A part withdrawn by the receive pipeline does not count, so its piece times out."""
    env = await start(dut, "abort_flint", watchdog=100_000, mrrs=2, timeout_us=1)
    env.far.policy = lambda piece: Response(rcb=64, merge=False,
                                            abort={piece.last_byte // 64 - piece.first_byte // 64})
    env.read(PAGE, 4)
    env.read(PAGE + 0x1000, 40)
    await env.drain(limit=3 * timeout_ceiling(1))
    if env.tracker.stats["answers SYNTH"] != 2:
        raise CheckFailure(f"{env.tracker.stats['answers SYNTH']} synthesized answers for two aborted reads")
    env.finish()


# MODEL FINDINGS
@cocotb.test()
async def test_far_ur_with_completions_blocked(dut):
    """Finding 2: UR on every piece while the near egress takes nothing; every read gets one UR once it drains."""
    env = await start(dut, "blocked_cinder", watchdog=200_000, mrrs=2, timeout_us=7)
    env.near.blocked = True
    env.far.policy = lambda piece: Response(kind="ur", latency=(6, 30))
    # more reads than the 140 of the top-level test, so that tags freed too early would overflow the queue
    reads = [env.read(PAGE + 0x200 * (n % 8), 1 + env.rng.randrange(128)) for n in range(200)]
    await env.wait_for(lambda: len(env.egress.issue_cycles) >= env.tags, 10_000, f"{env.tags} pieces issued")
    await env.cycles(1500)
    issued = len(env.egress.issue_cycles)
    env.log.info("with the near egress blocked: %d pieces issued, %d descriptors queued at most",
                 issued, env.queue.peak)
    env.near.blocked = False
    await env.drain(limit=50_000)
    if env.tracker.stats["answers UR"] != len(reads):
        raise CheckFailure(f"{env.tracker.stats['answers UR']} UR answers for {len(reads)} reads")
    await env.all_tags_usable()


async def wheel_round(env, victim_serial, victim_at, base, reads_count, newcomers):
    """One run from reset: reads_count silent reads, an answer for one of them at victim_at, then new reads."""
    await env.reset()
    base[0] = env.cycle
    env.backpressure(issue=1.0, cpl_gap=0.0, near_pop=1.0, near_tx=1.0, queue_delay=(0, 0))
    env.egress.started_delay = (1, 1)
    first_serial = env.serial

    def policy(piece):
        offset = piece.read.serial - first_serial
        if offset == victim_serial and victim_at is not None:
            return Response(at=base[0] + victim_at, merge=False)
        if offset >= reads_count:
            return Response(latency=(300, 300))
        return Response(kind="none")

    env.far.policy = policy
    reads = [env.read(PAGE + 0x40 * n, 1, 0xF, 0, tc=0, ro=False, ido=False, ns=False) for n in range(reads_count)]
    extra = [env.read(PAGE + 0x8000 + 0x40 * n, 1, 0xF, 0, tc=0, ro=False, ido=False, ns=False)
             for n in range(newcomers)]
    return reads, extra


@cocotb.test()
async def test_timeout_not_early_on_reused_tag(dut):
    """Finding 3: tags due at one wheel advance, one answered around the cycle its expiry is taken, reads reusing it."""
    env = await start(dut, "wheel_magnolia", watchdog=600_000, mrrs=2, timeout_us=1)
    base = [0]

    # calibration: every read silent, so the descriptor pushes show which tags share an advance
    reads, extra = await wheel_round(env, None, None, base, env.tags, 0)
    await env.drain(limit=10_000)
    pushes = sorted((read.desc_cycle - base[0], read.serial - reads[0].serial) for read in reads)
    bursts = [[pushes[0]]]
    for push in pushes[1:]:
        if push[0] - bursts[-1][-1][0] <= 1:
            bursts[-1].append(push)
        else:
            bursts.append([push])
    burst = max(bursts, key=len)
    env.log.info("timeouts in bursts of %s descriptor pushes, the largest from cycle %d to %d",
                 [len(b) for b in bursts], burst[0][0], burst[-1][0])
    if len(burst) < 3:
        raise CheckFailure(f"no three tags timed out together, bursts {[len(b) for b in bursts]}")

    # the victim's only completion sweeps the cycles around the push its timeout gave in calibration
    outcomes = []
    for position in (1, min(len(burst) - 1, 40)):
        push, victim = burst[position]
        for offset in range(-5, 4):
            reads, extra = await wheel_round(env, victim, push + offset, base, env.tags, 6)
            env.tracker.allow_racy = True
            await env.drain(limit=4 * timeout_ceiling(1) + 4000)
            target = reads[victim]
            tag = target.pieces[0].tag
            again = [read for read in extra if read.pieces[0].tag == tag]
            reuse = again[0].pieces[0].issue_cycle - base[0] if again else None
            outcomes.append("data" if target.kind == ANSWER_DATA else "timeout")
            env.log.info("burst position %d, completion at %+d from its calibrated push: %s, answer sent at %d, "
                         "tag %d reused at %s", position, offset, outcomes[-1], target.answer_cycle - base[0], tag,
                         reuse)
    # Every descriptor was checked against T, and each victim got one answer and a log entry only if it lost the
    # race. Both outcomes must have been seen, or the sweep missed the expiry.
    if "data" not in outcomes or "timeout" not in outcomes:
        raise CheckFailure(f"the sweep never crossed the expiry: outcomes {outcomes}")
    env.finish()


@cocotb.test()
async def test_far_ur_while_next_piece_issues(dut):
    """Finding 4: UR on piece 1 of a 1 KB read within 4 cycles either side of the issue of piece 2."""
    env = await start(dut, "race_vermilion", watchdog=400_000, mrrs=2, timeout_us=7)
    env.backpressure(issue=1.0, cpl_gap=0.0, near_pop=1.0, near_tx=1.0, queue_delay=(0, 0))
    env.egress.started_delay = (1, 1)
    for delta in range(-4, 5):
        error_at = {}

        def policy(piece):
            if piece.index == 0:
                error_at[piece.read.serial] = piece.start_cycle + 24
                return Response(kind="ur", at=piece.start_cycle + 24)
            return Response(latency=(10, 30))

        env.far.policy = policy
        env.egress.gate = lambda piece, cycle: (piece.index == 0 or
                                                (piece.read.serial in error_at
                                                 and cycle >= error_at[piece.read.serial] + delta))
        read = env.read(PAGE + 0x400 * (delta + 4), 256)
        await env.drain(limit=20_000)
        second = read.pieces[1]
        issued = "not issued" if second.issue_cycle is None else f"issued at {second.issue_cycle - read.end_cycle:+d}"
        env.log.info("UR at cycle %d, piece 2 %s, abandon at %s", read.end_cycle, issued,
                     "none" if read.abandon_cycle is None else f"{read.abandon_cycle - read.end_cycle:+d}")
        if read.kind != ANSWER_UR or env.tracker.stats["unexpected logged"]:
            raise CheckFailure(f"delta {delta}: answer {read.kind}, {env.tracker.stats['unexpected logged']} logged")
        env.egress.gate = None
        await env.all_tags_usable()


@cocotb.test(skip=too_few_tags("test_emission_bank_conflict", tags=9,
                               reason="reads of up to 1 KB at far MRRS 128 are up to 9 pieces"))
async def test_emission_bank_conflict(dut):
    """The last part of a read lands in the buffer line its emission reads first, with the emission ready at once."""
    env = await start(dut, "banks_alder", watchdog=600_000, mrrs=0, timeout_us=7)
    env.backpressure(issue=1.0, cpl_gap=0.0, near_pop=1.0, near_tx=1.0, queue_delay=(0, 0))

    def policy(piece):
        if len(piece.read.pieces) == 1:
            return Response(latency=(4, 40))
        if piece.index == 0:
            # the first piece, holding the first line of the answer, comes back last and in one part
            return Response(rcb=128, latency=(90, 110), spacing=(0, 0))
        return Response(latency=(4, 40), spacing=(0, 0))

    env.far.policy = policy
    rng = env.rng
    for mps in (0, 1):
        env.configure(near_mps=mps)
        for _ in range(300):
            length = rng.randint(2, 256)
            offset = rng.randrange(0, 32)
            env.read(PAGE + 0x1000 * rng.randrange(8) + 4 * offset, length, rng.choice(FIRST_ENABLES),
                     rng.choice(LAST_ENABLES))
        await env.drain(limit=200_000)
    await env.all_tags_usable()


@cocotb.test()
async def test_read_tags_back_to_back(dut):
    """One-DW reads issued every cycle with only two tags free: the tag just issued is never shown next."""
    env = await start(dut, "pairs_tundra", watchdog=300_000, mrrs=2, timeout_us=50)
    env.backpressure(issue=1.0, cpl_gap=0.0, near_pop=1.0, near_tx=1.0, queue_delay=(0, 0))
    env.egress.started_delay = (1, 1)
    env.far.policy = lambda piece: Response(hold=True)
    held = [env.read(PAGE + 4 * n, 1) for n in range(env.tags - 2)]
    await wait_for_starts(env, [read.pieces[0] for read in held], 2000, f"{env.tags - 2} tags held")
    env.far.policy = lambda piece: Response(latency=(1, 3), spacing=(0, 0))

    # each round offers four reads at once once both tags have been free for a while, so the first two can go
    # in consecutive cycles and the other two wait for a tag
    pairs = 0
    for _ in range(150):
        mark = len(env.egress.issue_cycles)
        reads = [env.read(PAGE + 0x1000 + 4 * env.rng.randrange(1024), 1, 0xF, 0) for _ in range(4)]
        await env.wait_for(lambda: all(read.answer_cycle is not None for read in reads), 2000, "four reads answered")
        await env.cycles(20)
        cycles = env.egress.issue_cycles[mark:]
        pairs += sum(1 for a, b in zip(cycles, cycles[1:]) if b == a + 1)
    env.log.info("600 one-DW reads on two free tags: %d issued in the cycle after another", pairs)
    if pairs < 100:
        raise CheckFailure(f"only {pairs} reads were issued in the cycle after another with a second tag free, "
                           "so the pick that masks the tag just issued was hardly exercised")
    env.far.release()
    await env.drain(limit=20_000)
    env.finish()


# THROUGHPUT
@cocotb.test()
async def test_read_throughput_512_bytes(dut):
    """Measured: cycles per 512-byte read answered, completions one beat per cycle, near egress always ready."""
    results = []
    env = await start(dut, "throughput_cedar", watchdog=400_000, mrrs=2, near_mps=1, far_mps=1, timeout_us=50)
    env.backpressure(issue=1.0, cpl_gap=0.0, near_pop=1.0, near_tx=1.0, queue_delay=(0, 0))
    env.egress.started_delay = (1, 1)
    for far_mps, rcb in ((1, 256), (0, 128), (1, 64)):
        env.configure(far_mps=far_mps)
        env.far.policy = lambda piece, rcb=rcb: Response(rcb=rcb, merge=False, latency=(24, 24), spacing=(0, 0))
        reads = [env.read(PAGE + 0x200 * (n % 8), 128, tc=0, ro=False) for n in range(400)]
        await env.drain(limit=100_000)
        # answers leave in any order, so the rate is taken over the middle of the sorted answer times
        done = sorted(read.answer_cycle for read in reads)
        cycles = (done[300] - done[100]) / 200
        parts = 512 // rcb
        input_cycles = 512 // 64 + parts  # every beat, and one idle cycle after each part
        results.append((rcb, cycles, input_cycles))
        size = "" if env.tags == FULL_TAGS else f", unit built with {env.tags} tags"
        report(env, f"512-byte reads with {rcb}-byte far completions: {cycles:.2f} cycles per read answered "
                    f"(completion input needs {input_cycles} cycles per read, near MPS 256{size})")
    env.finish()


