import time

import cocotb
from cocotb.triggers import Edge, Event, First, Timer
from cocotb.utils import get_sim_time

CYCLES_PER_US = 575
PERIOD_PS = 2000  # the testbench clock, 1 ns high and 1 ns low
FIRST_EDGE_PS = 1000
SLOTS = 16
STAMP_AHEAD = 9  # current slot plus 9 (Design review, First review, case 1)
RESET_TIMEOUT_US = 50_000  # CPL_TIMEOUT out of reset
LOAD_CYCLES = 20  # from a new T on i_timeout_us to the first piece timed with it
EIGHTHS_BITS = 19  # width of the tick count and of each wheel's quarantine end


def cycle_now():
    """Index of the latest rising edge; the cycle it starts runs until the next one."""
    return int(get_sim_time("ps") - FIRST_EDGE_PS) // PERIOD_PS


def window(timeout_us):
    """Cycles from issue to expiry allowed by Completion timeout: more than T, at most T + T/8 rounded up."""
    return CYCLES_PER_US * timeout_us + 1, -(-CYCLES_PER_US * 9 * timeout_us // 8)


class Piece:
    def __init__(self, label, cycle, wheel, slot, timeout_us):
        self.label = label
        self.cycle = cycle
        self.wheel = wheel
        self.stamp = (slot + STAMP_AHEAD) % SLOTS
        self.timeout_us = timeout_us
        self.expired = None

    def problem(self):
        low, high = window(self.timeout_us)
        if self.expired is None:
            return f"{self.label}: issued in cycle {self.cycle} on wheel {self.wheel}, never expired"
        elapsed = self.expired - self.cycle
        if not low <= elapsed <= high:
            return (f"{self.label}: issued in cycle {self.cycle} on wheel {self.wheel}, expired after {elapsed} "
                    f"cycles, T = {self.timeout_us} us allows {low} to {high}")
        return None


class WheelBench:
    """Drives the wheel's inputs as the tag tracker would and finds each piece's expiry from its stamp.

    A piece joins the wheel o_active shows in its issue cycle, with that wheel's slot plus 9 as its stamp, and
    expires in the first cycle in which the wheel shows the stamp."""

    def __init__(self, dut):
        self.dut = dut
        self.pieces = []
        self.busy = [0, 0]
        self.steps = {0: [], 1: []}  # (cycle, slot) of every slot change
        self.errors = []
        self.settled = Event()
        self.stepped = Event()
        self.watcher = None

    def sample(self):
        slots = self.dut.o_slot.value.integer
        advance = self.dut.o_advance.value.integer
        return (int(self.dut.o_active.value), [(slots >> (4 * wheel)) & 0xF for wheel in range(2)],
                [(advance >> wheel) & 1 for wheel in range(2)])

    async def reset(self, timeout_us=RESET_TIMEOUT_US):
        dut = self.dut
        dut.i_rst_n.value = 0
        dut.i_busy.value = 0
        dut.i_timeout_us.value = timeout_us
        await self.to_middle(cycle_now() + 6)
        dut.i_rst_n.value = 1
        await self.to_middle(cycle_now() + 2)
        self.watcher = cocotb.start_soon(self.watch())

    async def to_middle(self, cycle):
        """Wait until the middle of the given cycle, where every output holds its value for that cycle."""
        target = FIRST_EDGE_PS + cycle * PERIOD_PS + PERIOD_PS // 2
        now = get_sim_time("ps")
        assert target > now, f"cycle {cycle} has passed"
        await Timer(target - now, "ps")

    async def set_timeout(self, timeout_us):
        self.dut.i_timeout_us.value = timeout_us
        await self.to_middle(cycle_now() + LOAD_CYCLES)

    async def watch(self):
        _, last, _ = self.sample()
        while True:
            await Edge(self.dut.o_slot)
            cycle = cycle_now()
            _, slots, _ = self.sample()
            for wheel in range(2):
                if slots[wheel] == last[wheel]:
                    continue
                self.steps[wheel].append((cycle, slots[wheel]))
                if slots[wheel] != (last[wheel] + 1) % SLOTS:
                    self.errors.append(f"wheel {wheel} in cycle {cycle}: slot {last[wheel]} went to {slots[wheel]}")
                for piece in self.pieces:
                    if piece.wheel == wheel and piece.expired is None and piece.stamp == slots[wheel]:
                        piece.expired = cycle
                if self.busy[wheel] and not self.waiting(wheel):
                    cocotb.start_soon(self.drive_busy(wheel, 0, cycle + 1))
            last = slots
            self.stepped.set()
            if self.pieces and not self.waiting():
                self.settled.set()

    def waiting(self, wheel=None):
        return [piece for piece in self.pieces if piece.expired is None and wheel in (None, piece.wheel)]

    async def drive_busy(self, wheel, value, cycle):
        """i_busy of a wheel changes in the given cycle, as the tag state registers would."""
        await self.to_middle(cycle)
        if value or not self.waiting(wheel):
            self.busy[wheel] = value
            self.dut.i_busy.value = self.busy[0] | self.busy[1] << 1

    def issue(self, label, timeout_us):
        """A piece header is taken in the current cycle: it joins the active wheel with the current slot."""
        cycle = cycle_now()
        active, slots, _ = self.sample()
        piece = Piece(label, cycle, active, slots[active], timeout_us)
        self.pieces.append(piece)
        self.settled.clear()
        if not self.busy[active]:
            self.busy[active] = 1  # counted at once, driven from the next cycle
            cocotb.start_soon(self.drive_busy(active, 1, cycle + 1))
        return piece

    async def next_step(self, wheel, limit):
        """Wait for the slot change of a wheel; returns its cycle."""
        count = len(self.steps[wheel])
        deadline = cycle_now() + limit
        while len(self.steps[wheel]) == count:
            assert cycle_now() < deadline, f"wheel {wheel} did not step within {limit} cycles"
            self.stepped.clear()
            await First(self.stepped.wait(), Timer(limit * PERIOD_PS, "ps"))
        return self.steps[wheel][-1][0]

    async def last_cycle_of_slot(self, wheel, limit):
        """Wait for the cycle after o_advance of a wheel, the last one before its slot changes."""
        deadline = cycle_now() + limit
        while not self.sample()[2][wheel]:
            assert cycle_now() < deadline, f"wheel {wheel}: no o_advance within {limit} cycles"
            await First(Edge(self.dut.o_advance), Timer(limit * PERIOD_PS, "ps"))
        await self.to_middle(cycle_now() + 1)
        return cycle_now()

    async def settle(self, limit):
        if self.waiting():
            await First(self.settled.wait(), Timer(limit * PERIOD_PS, "ps"))

    def problems(self, what):
        found = list(self.errors) + [text for text in (piece.problem() for piece in self.pieces) if text]
        elapsed = [piece.expired - piece.cycle for piece in self.pieces if piece.expired is not None]
        values = {piece.timeout_us for piece in self.pieces}
        if elapsed and len(values) == 1:
            low, high = window(values.pop())
            cocotb.log.info("RESULT %s: %d pieces, expiry after %d to %d cycles, allowed %d to %d", what,
                            len(self.pieces), min(elapsed), max(elapsed), low, high)
        return [f"{what}: {len(found)} problem(s): " + "; ".join(found[:6])] if found else []

    def check(self, what):
        found = self.problems(what)
        assert not found, found[0]


async def every_cycle(bench, timeout_us, slots):
    """Pieces issued in every cycle of several whole slots of the active wheel, and the first of the next."""
    active = bench.sample()[0]
    step_cycles = CYCLES_PER_US * timeout_us // 8 + 2
    start = await bench.next_step(active, 2 * step_cycles)
    await bench.to_middle(start)
    for _ in range(slots):
        while True:
            bench.issue(f"T = {timeout_us} us, cycle {cycle_now() - start} after a step", timeout_us)
            if bench.sample()[2][bench.sample()[0]]:
                await bench.to_middle(cycle_now() + 1)
                break
            await bench.to_middle(cycle_now() + 1)
    bench.issue(f"T = {timeout_us} us, first cycle of the slot after", timeout_us)
    await bench.settle(2 * window(timeout_us)[1])


@cocotb.test()
async def test_window_1_and_7_us_from_every_cycle_of_a_slot(dut):
    """T = 1 us and T = 7 us over eight slots each, which meet every phase of the prescaler, a piece issued in
    every cycle: each expires more than T and at most T + T/8 after its issue."""
    failures = []
    for timeout_us, slots in ((1, 8), (7, 8)):
        bench = WheelBench(dut)
        await bench.reset()
        await bench.set_timeout(timeout_us)
        bench.issue(f"T = {timeout_us} us, first cycle after the value is loaded", timeout_us)
        await every_cycle(bench, timeout_us, slots)
        bench.watcher.kill()
        failures += bench.problems(f"T = {timeout_us} us")
    assert not failures, " | ".join(failures)


@cocotb.test()
async def test_window_8_us_from_every_cycle_of_a_slot(dut):
    """T = 8 us, where a slot is exactly one microsecond: a piece issued in every cycle of two slots expires more
    than T and at most T + T/8 after its issue."""
    bench = WheelBench(dut)
    await bench.reset()
    await bench.set_timeout(8)
    await every_cycle(bench, 8, 2)
    bench.watcher.kill()
    bench.check("T = 8 us")


@cocotb.test()
async def test_window_50000_us_early_and_late_in_a_slot(dut):
    """T = 50,000 us, the reset value: pieces issued in the first cycles after reset, in the first, second, a
    middle and the last cycle of a slot and in the first of the next, each expiring in (T, T + T/8]."""
    timeout_us = 50_000
    bench = WheelBench(dut)
    wall = time.monotonic()
    await bench.reset(timeout_us)
    bench.issue("first cycle after reset", timeout_us)
    step_cycles = CYCLES_PER_US * timeout_us // 8
    active = bench.sample()[0]
    start = await bench.next_step(active, step_cycles + 2)
    bench.issue("first cycle of a slot", timeout_us)
    await bench.to_middle(start + 1)
    bench.issue("second cycle of a slot", timeout_us)
    await bench.to_middle(start + step_cycles // 2)
    bench.issue("middle of a slot", timeout_us)
    await bench.to_middle(start + step_cycles - 2)
    last = await bench.last_cycle_of_slot(active, 8)
    bench.issue("last cycle of a slot", timeout_us)
    following = await bench.next_step(active, 2)
    assert following == last + 1, f"slot changed in cycle {following}, not right after cycle {last}"
    bench.issue("first cycle of the next slot", timeout_us)
    await bench.settle(2 * window(timeout_us)[1])
    bench.watcher.kill()
    cycles = cycle_now()
    cocotb.log.info("RESULT wheel at T = 50,000 us: %d cycles simulated in %.0f s, a slot lasts %d cycles",
                    cycles, time.monotonic() - wall, last + 1 - start)
    bench.check("T = 50,000 us")


@cocotb.test()
async def test_two_wheels_and_a_third_value(dut):
    """Pieces at T = 3 us, then T = 5 us while they are outstanding, then T = 2 us while both are: the third
    value waits, so those pieces are timed with 5 us, and pieces issued once the 3 us ones have expired get 2 us."""
    bench = WheelBench(dut)
    await bench.reset()
    await bench.set_timeout(3)
    first = bench.issue("T = 3 us", 3)
    await bench.to_middle(cycle_now() + 97)
    bench.issue("T = 3 us, later", 3)
    await bench.set_timeout(5)
    second = bench.issue("T = 5 us while 3 us pieces are out", 5)
    await bench.to_middle(cycle_now() + 131)
    bench.issue("T = 5 us, later", 5)
    await bench.set_timeout(2)
    bench.issue("T = 2 us written while both values are out, timed with 5 us", 5)
    await bench.to_middle(cycle_now() + 211)
    bench.issue("T = 2 us written while both values are out, later, timed with 5 us", 5)
    assert first.wheel != second.wheel, f"the 3 us and the 5 us pieces went to the same wheel {first.wheel}"

    limit = 2 * window(3)[1]
    while bench.waiting(first.wheel):
        assert cycle_now() - first.cycle < limit, "3 us pieces outstanding for too long"
        await bench.to_middle(cycle_now() + 16)
    await bench.to_middle(cycle_now() + LOAD_CYCLES)
    third = bench.issue("T = 2 us once the 3 us pieces have expired", 2)
    await bench.to_middle(cycle_now() + 61)
    bench.issue("T = 2 us once the 3 us pieces have expired, later", 2)
    await bench.settle(2 * window(5)[1])
    bench.watcher.kill()
    bench.check("three values of T")
    assert third.wheel == first.wheel, f"the 2 us pieces went to wheel {third.wheel}, not the free wheel {first.wheel}"


@cocotb.test()
async def test_quarantine_end_from_every_cycle_of_a_microsecond(dut):
    """A tag entering quarantine in any cycle of a microsecond, at T = 1, 7 and 3 us loaded in turn into the active
    wheel: the tick it waits for ends more than T and at most T + T/8 after its entry."""
    bench = WheelBench(dut)
    await bench.reset()
    failures = []
    for timeout_us in (1, 7, 3):
        await bench.set_timeout(timeout_us)
        active = bench.sample()[0]
        low, high = window(timeout_us)
        entries = CYCLES_PER_US + 1
        start = cycle_now() + 1
        samples = []  # (tick, ticks so far, quarantine end of the active wheel) of each cycle from start
        for cycle in range(start, start + entries + high + 2):
            await bench.to_middle(cycle)
            until = dut.o_quar_until.value.integer
            samples.append((int(dut.o_tick.value), dut.o_eighths.value.integer,
                            (until >> (EIGHTHS_BITS * active)) & ((1 << EIGHTHS_BITS) - 1)))
        held = []
        for entry in range(entries):
            end = samples[entry][2]
            leave = next((cycle for cycle in range(entry + 1, len(samples))
                          if samples[cycle][0] and samples[cycle][1] == end), None)
            if leave is None or not low <= leave - entry <= high:
                failures.append(f"T = {timeout_us} us: entry {entry} cycles after the load settled is held "
                                f"{'past the samples' if leave is None else leave - entry} cycles, allowed {low} "
                                f"to {high}")
            else:
                held.append(leave - entry)
        if held:
            cocotb.log.info("RESULT quarantine at T = %d us: %d entries held %d to %d cycles, allowed %d to %d",
                            timeout_us, entries, min(held), max(held), low, high)
    bench.watcher.kill()
    assert not failures, f"{len(failures)} entries out of the window: " + "; ".join(failures[:6])
