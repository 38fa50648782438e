import logging
import random
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Combine, RisingEdge
from cocotbext.pcie.core.utils import PcieId

from .controller import Controller
from .host import Host
from .memory import FarMemory
from .model import (
    CONT_ARM, EVENT_FLR, EVENT_HOT_RESET, EVENT_INITIATE_FLR, EVENT_LINK_DOWN, EVENT_STALL, CFG_BAR0, CFG_COMMAND, CFG_DEVICE_CONTROL, CFG_ID, COMMAND_MASTER, COMMAND_MEMORY, CONT_ALL_ONES,
    DEVCTL_EXT_TAG, DEVCTL_MPS_SHIFT, DEVCTL_MRRS_SHIFT, DEVCTL_NO_SNOOP, DEVCTL_RELAXED, MASK64, Model, Outcome,
    REG_CONT_CTRL, REG_CONT_STATUS, STATUS_CONTAINED, REG_CPL_TIMEOUT, REG_RID_CTRL, REG_RID_ENTRY, REG_SEG_TABLE, RID_VALID, SEG_BASE_LOW, SEG_SHIFTS,
    SEG_VALID,
)
from .scoreboard import EVENT_LATENCY, Scoreboard

CLOCK_PS = 1740  # 575 MHz rounded to an even number of picoseconds
SETTLE_CYCLES = 48
INITIATED_RESET_CYCLES = 16
EVENT_PORTS = {EVENT_LINK_DOWN: ("link_up", 0), EVENT_HOT_RESET: ("hot_reset", 1), EVENT_FLR: ("flr", 1)}


class WatchdogExpired(Exception):
    pass


@dataclass
class Layout:
    """Bus, device and BAR bases that a host gives its side at enumeration."""

    bus: int
    device: int
    bar0: int
    bar2: int
    bar4: int


LAYOUTS = {
    # side A keeps BAR0 and window 0 below 4 GB, side B puts BAR0 above it
    "A": Layout(bus=0x1A, device=0x03, bar0=0xF000_0000, bar2=0x8000_0000, bar4=0x1000_0000_0000),
    "B": Layout(bus=0x2B, device=0x11, bar0=0x40_0000_0000, bar2=0x9000_0000, bar4=0x2000_0000_0000),
}


class Side:
    def __init__(self, env, name):
        self.env = env
        self.name = name
        self.ctrl = Controller(env, name)
        self.host = Host(env, self)
        self.mem = FarMemory(self)
        self.peer = None

    @property
    def state(self):
        """The model's view of this side."""
        return self.env.model.sides[self.name]


class Env:
    def __init__(self, dut, seed="default", watchdog=200_000, seg_shifts=SEG_SHIFTS):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.log = logging.getLogger("cocotb.tb")
        self.model = Model(seg_shifts)
        self.cycle = 0
        self.watchdog = watchdog
        self.in_reset = True

        dut.i_rst_n.setimmediatevalue(0)
        self.a = Side(self, "A")
        self.b = Side(self, "B")
        self.a.peer = self.b
        self.b.peer = self.a
        self.sides = (self.a, self.b)
        self.scoreboard = Scoreboard(self.model, {"A": self.a.mem, "B": self.b.mem})
        self.scoreboard.on_initiate_flr = self.initiate_flr_started
        self.failed = {"A": set(), "B": set()}  # event codes whose reset input each side holds now

        cocotb.start_soon(Clock(dut.i_clk, CLOCK_PS, units="ps").start())
        cocotb.start_soon(self.run())
        self.log.info("environment seed %r, watchdog %d cycles", seed, watchdog)

    # CYCLE LOOP
    async def run(self):
        edge = RisingEdge(self.dut.i_clk)
        while True:
            await edge
            self.cycle += 1
            if self.cycle > self.watchdog:
                raise WatchdogExpired(f"watchdog: {self.watchdog} cycles passed; still outstanding: "
                                      f"{self.scoreboard.outstanding()[:4]}")
            if self.in_reset:
                continue
            self.model.now = self.cycle
            self.a.ctrl.step(self.cycle)
            self.b.ctrl.step(self.cycle)
            if self.a.mem.jobs:
                self.a.mem.step(self.cycle)
            if self.b.mem.jobs:
                self.b.mem.step(self.cycle)

    async def cycles(self, count):
        edge = RisingEdge(self.dut.i_clk)
        for _ in range(count):
            await edge

    async def wait_for(self, condition, limit, what):
        """Wait until condition() holds, checked once a cycle, and fail after limit cycles."""
        edge = RisingEdge(self.dut.i_clk)
        for _ in range(limit):
            if condition():
                return
            await edge
        raise AssertionError(f"{what} not seen within {limit} cycles{self.first_errors()}")

    def first_errors(self, count=3):
        """The first scoreboard errors, to show with a failure that they may explain."""
        errors = self.scoreboard.errors[:count]
        return "; scoreboard: " + " | ".join(errors) if errors else ""

    # RX DISPATCH
    def submit(self, side, frame, item, non_posted):
        ctrl = side.ctrl
        if non_posted:
            if ctrl.grants and not ctrl.pending_np:
                ctrl.grants -= 1
            else:
                ctrl.pending_np.append((frame, item))
                return
        self.dispatch(ctrl, frame, item)

    def dispatch(self, ctrl, frame, item):
        """The TLP takes its place on the RX stream, so the model decodes it now, or once RX takes the far
        completion ahead of it."""
        if ctrl.defer(item):
            ctrl.queue_rx(frame, item.tlp, item)
            return Outcome(action="deferred")
        outcome = self.model.receive(ctrl.name, item)
        outcome.rx_tlp = item.tlp
        outcome.source = ctrl.name
        self.scoreboard.expect(ctrl.name, outcome)
        ctrl.queue_rx(frame, item.tlp)
        return outcome

    # RESET
    async def reset(self, cycles=8, held=None):
        """i_rst_n low for cycles edges. held maps a side to an event code whose input stays asserted through the
        reset and after it, so that no edge sees it released."""
        held = held or {}
        self.dut.i_rst_n.value = 0
        self.in_reset = True
        self.scoreboard.cancel_waiters()
        for side in self.sides:
            side.ctrl.reset_state()
            side.ctrl.restore_ports()
            side.ctrl.drive_credits()
            side.mem.clear()
            self.failed[side.name] = set()
        for side, code in held.items():
            port, value = EVENT_PORTS[code]
            side.ctrl.ports[port].setimmediatevalue(value)
            self.failed[side.name] = {code}
            if code in (EVENT_LINK_DOWN, EVENT_HOT_RESET):
                side.ctrl.tx_discard = self.cycle
        self.scoreboard.flush()
        self.scoreboard.resync_memory()
        self.model.reset()
        for side in held:
            self.model.cont.set_in_reset(side.name, True)
        await self.cycles(cycles)
        self.dut.i_rst_n.value = 1
        self.in_reset = False
        await RisingEdge(self.dut.i_clk)

    # CONTAINMENT EVENTS
    def side(self, name):
        return self.a if name == "A" else self.b

    def contain(self, codes, latest=None, uncertain=None, follow=None):
        """The model and scoreboard take an event of the sides in codes, sampled at the next clock edge."""
        self.model.now = self.cycle
        self.scoreboard.keep_timeout_answers(codes, (self.cycle + 1 if latest is None else latest) + EVENT_LATENCY)
        self.model.containment_event(codes, uncertain=self.busy() if uncertain is None else uncertain)
        self.scoreboard.contain(codes, self.cycle + 1, latest, follow)

    def fail(self, events):
        """Drive the reset inputs of one or both sides in this cycle: events maps a side to code 1, 2 or 3."""
        uncertain = self.busy()
        for side, code in events.items():
            port, value = EVENT_PORTS[code]
            side.ctrl.drive(port, value)
            self.failed[side.name].add(code)
            side.ctrl.forget_grants()
            side.ctrl.reset_begins = (self.cycle + 1, self.cycle + 1 + EVENT_LATENCY)
            cut = code in (EVENT_LINK_DOWN, EVENT_HOT_RESET)
            side.ctrl.abandon(keep_in_flight=not cut)
            if cut:
                side.ctrl.cut_tx()
                side.mem.clear()
            self.model.cont.set_in_reset(side.name, True)
        self.contain({side.name: min(self.failed[side.name]) for side in events}, uncertain=uncertain)

    def recover(self, *sides):
        """Release every reset input of the sides, which then wait to be enumerated again."""
        self.model.now = self.cycle
        for side in sides:
            for code in self.failed[side.name]:
                port, value = EVENT_PORTS[code]
                side.ctrl.drive(port, 1 - value)
            self.failed[side.name] = set()
            side.ctrl.resume_tx()
            self.model.cont.set_in_reset(side.name, False)

    def initiate_flr_started(self, name, cycle):
        """The completion of a write of Initiate FLR has started on TX, so the side's function reset begins."""
        side = self.side(name)
        side.ctrl.forget_grants()
        side.ctrl.reset_begins = (cycle + 1, cycle + 1 + EVENT_LATENCY)
        self.model.cont.set_in_reset(name, True)
        self.contain({name: EVENT_INITIATE_FLR}, latest=cycle)
        cocotb.start_soon(self.end_initiated_reset(name))

    async def end_initiated_reset(self, name):
        await self.cycles(INITIATED_RESET_CYCLES + 1)
        self.model.now = self.cycle
        self.model.cont.set_in_reset(name, False)

    def stall_event(self, side, latest, follow=1):
        """An egress stall of side was seen by latest; its function reset came unannounced. follow is the number
        of TLPs from before the event that may still start on the side's TX after it (see held_port)."""
        self.contain({side.name: EVENT_STALL}, latest, follow={side.name: follow})

    def held_port(self, side):
        """The beat on TX of side while its partner holds tready low, and how many TLPs not yet taken an egress
        stall then still sends: the TLP on the port if its header is waiting, and the one chosen to follow it
        unless the beat on the port is not the last of its TLP. Returns (beat, count), beat one of "empty",
        "single" (a one-beat TLP), "header", "middle" and "last"."""
        ctrl = side.ctrl
        bus = ctrl.tx_bus
        assert bus.tready.value.binstr == "0", f"TX {side.name} takes beats, so its port holds nothing"
        if bus.tvalid.value.binstr != "1":
            return "empty", 1
        last = bus.tlast.value.binstr == "1"
        if not ctrl.tx_beats:
            return ("single", 2) if last else ("header", 1)
        return ("last", 1) if last else ("middle", 0)

    async def rearm(self, limit=4_000, order=("A", "B")):
        """Both hosts arm, and the bridge re-arms once its flush has finished; returns the cycles waited."""
        for name in order:
            side = self.side(name)
            await side.host.bar0_write(REG_CONT_CTRL, [CONT_ARM | (CONT_ALL_ONES if side.state.all_ones else 0)])
        start = self.cycle
        while self.cycle - start < limit:
            status = (await self.a.host.bar0_read(REG_CONT_STATUS))[0]
            if not status & STATUS_CONTAINED:
                self.model.now = self.cycle
                self.model.rearmed()
                self.scoreboard.settle()
                return self.cycle - start
            await self.cycles(20)
        raise AssertionError(f"bridge still contained {limit} cycles after both sides armed{self.first_errors()}")

    # ENUMERATION
    async def enumerate(self, mps=(256, 256), mrrs=(512, 512), layouts=None, relaxed=True, no_snoop=True,
                        ext_tag=(False, False)):
        """Both hosts size and program the BARs and enable the function through configuration TLPs."""
        layouts = layouts or LAYOUTS
        tasks = []
        for index, side in enumerate(self.sides):
            tasks.append(cocotb.start_soon(self.enumerate_side(
                side, layouts[side.name], mps[index], mrrs[index], relaxed, no_snoop, ext_tag[index])))
        await Combine(*tasks)

    async def enumerate_side(self, side, layout, mps, mrrs, relaxed, no_snoop, ext_tag=False):
        host = side.host
        host.target = PcieId(layout.bus, layout.device, 0)
        await host.cfg_read(CFG_ID)

        for bar, base in ((0, layout.bar0), (2, layout.bar2), (4, layout.bar4)):
            register = CFG_BAR0 + 4 * bar
            await host.cfg_write(register, 0xFFFFFFFF)
            await host.cfg_write(register + 4, 0xFFFFFFFF)
            low = await host.cfg_read(register)
            high = await host.cfg_read(register + 4)
            size = (~((high << 32 | low) & ~0xF) & MASK64) + 1
            want = 1 << side.state.bar_shift(bar)
            assert size == want, f"side {side.name} BAR{bar}: sized as {size:#x}, specification gives {want:#x}"
            assert base % want == 0, f"side {side.name} BAR{bar}: base {base:#x} is not aligned to its size"
            await host.cfg_write(register, base & 0xFFFFFFFF)
            await host.cfg_write(register + 4, base >> 32)
            host.bars[bar] = base

        control = (mps_code(mps) << DEVCTL_MPS_SHIFT) | (mps_code(mrrs) << DEVCTL_MRRS_SHIFT)
        control |= DEVCTL_RELAXED if relaxed else 0
        control |= DEVCTL_NO_SNOOP if no_snoop else 0
        control |= DEVCTL_EXT_TAG if ext_tag else 0
        await host.cfg_write(CFG_DEVICE_CONTROL, control)
        await host.cfg_write(CFG_COMMAND, COMMAND_MEMORY | COMMAND_MASTER)
        await host.cfg_read(CFG_DEVICE_CONTROL)
        await host.cfg_read(CFG_COMMAND)

    # BAR0 TABLES
    async def program_segment(self, side, window, index, base, valid=True, order="pair"):
        """Write a segment entry through BAR0: one 2 DW write, or low then high, or high then low."""
        offset = REG_SEG_TABLE[window] + 8 * index
        low = (base & SEG_BASE_LOW) | (SEG_VALID if valid else 0)
        high = base >> 32 & 0xFFFFFFFF
        if order == "pair":
            await side.host.bar0_write(offset, [low, high])
        elif order == "low_high":
            await side.host.bar0_write(offset, [low])
            await side.host.bar0_write(offset + 4, [high])
        elif order == "high_low":
            await side.host.bar0_write(offset + 4, [high])
            await side.host.bar0_write(offset, [low])
        else:
            raise ValueError(f"unknown segment write order {order}")

    async def program_rid(self, side, index, rid, valid=True):
        await side.host.bar0_write(REG_RID_ENTRY + 4 * index, [(RID_VALID if valid else 0) | (int(rid) & 0xFFFF)])

    async def rid_enable(self, side, on):
        await side.host.bar0_write(REG_RID_CTRL, [1 if on else 0])

    async def device_control(self, side, mps=None, mrrs=None, ext_tag=None, relaxed=None, no_snoop=None):
        """Change fields of side's Device Control register and leave the others as they are."""
        control = side.state.device_control
        fields = (
            (mps, 0x7 << DEVCTL_MPS_SHIFT, lambda size: mps_code(size) << DEVCTL_MPS_SHIFT),
            (mrrs, 0x7 << DEVCTL_MRRS_SHIFT, lambda size: mps_code(size) << DEVCTL_MRRS_SHIFT),
            (ext_tag, DEVCTL_EXT_TAG, lambda on: DEVCTL_EXT_TAG if on else 0),
            (relaxed, DEVCTL_RELAXED, lambda on: DEVCTL_RELAXED if on else 0),
            (no_snoop, DEVCTL_NO_SNOOP, lambda on: DEVCTL_NO_SNOOP if on else 0),
        )
        for value, mask, encode in fields:
            if value is not None:
                control = (control & ~mask) | encode(value)
        await side.host.cfg_write(CFG_DEVICE_CONTROL, control, be=0x3)

    async def set_read_timeout(self, side, microseconds=None, all_ones=None):
        """Program side's CPL_TIMEOUT and CONT_CTRL.ALL_ONES through BAR0."""
        if microseconds is not None:
            await side.host.bar0_write(REG_CPL_TIMEOUT, [microseconds])
        if all_ones is not None:
            await side.host.bar0_write(REG_CONT_CTRL, [CONT_ALL_ONES if all_ones else 0])

    # TRAFFIC SETTINGS
    def backpressure(self, tx_pause=0.3, rx_gaps=0.2):
        for side in self.sides:
            side.ctrl.tx_pause(tx_pause)
            side.ctrl.rx_gaps(rx_gaps)

    # COMPLETION
    def busy(self):
        for side in self.sides:
            if not side.ctrl.rx_idle() or side.ctrl.tx_beats or side.mem.jobs:
                return True
        return bool(self.scoreboard.outstanding())

    async def quiesce(self, max_cycles=20_000):
        """Wait until every expected TLP has arrived and the streams have been quiet for a while."""
        start = self.cycle
        quiet = 0
        while quiet < SETTLE_CYCLES:
            await RisingEdge(self.dut.i_clk)
            quiet = 0 if self.busy() else quiet + 1
            if self.cycle - start > max_cycles:
                missing = self.scoreboard.outstanding()
                waiting = [f"RX {side.name}: {len(side.ctrl.pending_np)} NP waiting for a grant, "
                           f"{side.ctrl.source.count()} queued" for side in self.sides if not side.ctrl.rx_idle()]
                raise AssertionError(f"not quiet after {max_cycles} cycles: {missing + waiting}{self.first_errors()}")

    def check(self):
        """Final check: no mismatch, nothing missing, far memories as the model predicts."""
        if self.scoreboard.events:
            self.scoreboard.settle()
        problems = list(self.scoreboard.errors)
        problems += [f"missing: {text}" for text in self.scoreboard.outstanding()]
        problems += self.scoreboard.read_problems()
        problems += self.scoreboard.memory_differences()
        if problems:
            shown = "\n  ".join(problems[:20])
            raise AssertionError(f"{len(problems)} scoreboard problem(s):\n  {shown}")
        matched = self.scoreboard.matched
        self.log.info("scoreboard clean: %d writes, %d read pieces, %d completions, %d messages matched",
                      matched["write"], matched["piece"], matched["completion"], matched["message"])


def mps_code(size):
    return {128: 0, 256: 1, 512: 2, 1024: 3, 2048: 4, 4096: 5}[size]
