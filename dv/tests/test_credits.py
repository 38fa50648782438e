from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.pcie.core.tlp import TlpAttr, TlpType

from tb.controller import CREDIT_CLASSES, CREDIT_WIDTH
from tb.env import Env
from tb.model import (
    CFG_CAP_POINTER, CFG_CLASS, CFG_DEVICE_CONTROL, CFG_ID, CFG_INTERRUPT, CFG_LINK_CAP, CFG_SUBSYSTEM,
    COMPLETION_TYPES, DEVCTL_MPS_SHIFT, MEMORY_WRITES, MESSAGE_TYPES, REG_ID, REG_RID_CTRL, REG_RID_ENTRY,
    REG_SEG_TABLE, REG_SIDE, REG_WINDOWS, SEG_SHIFTS,
)

PAGE = 4096
WRITE_FORMS = (TlpType.MEM_WRITE, TlpType.MEM_WRITE_64)

# Segments each side programs, per window: index -> base
SEGMENTS = {
    0: {1: 0x0000_0000_4560_0000, 6: 0x0000_0123_4560_0000},
    1: {2: 0x0000_0012_0000_0000, 5: 0x0000_0000_0000_0000},
}
UNPROGRAMMED = {0: 9, 1: 11}
NO_BAR = (0xC000_0000, 0x5000_0000_0000)  # outside every BAR of both sides

# REQUEST MIX
CFG_READ_REGISTERS = tuple(range(0, 0x100, 4)) + (0x100, 0x148, 0x400, 0xFFC)
CFG_WRITE_REGISTERS = (CFG_INTERRUPT, CFG_INTERRUPT, CFG_ID, CFG_CLASS, CFG_SUBSYSTEM, CFG_CAP_POINTER,
                       CFG_LINK_CAP, 0x0A0, 0x100, 0x204)
BAR0_ONE_DW = (REG_ID, REG_WINDOWS, REG_SIDE, 0x00C, 0x010, 0x800, REG_RID_CTRL,
               REG_RID_ENTRY, REG_RID_ENTRY + 4 * 17, REG_RID_ENTRY + 4 * 31)
BAR0_TWO_DW = (REG_ID, REG_WINDOWS, 0x00C, REG_RID_ENTRY + 4 * 6, 0x0FF8)
REQUEST_KINDS = ("cfg_read", "cfg_write", "bar0_read", "refused_read")
REQUEST_WEIGHTS = (25, 25, 30, 20)
WITH_DATA = {"cfg_read": True, "cfg_write": False, "bar0_read": True, "refused_read": False}
FIRST_BE = (0xF, 0xE, 0xC, 0x8)
LAST_BE = (0x1, 0x3, 0x7, 0xF)

# BOUNDS (cycles)
ARRIVAL_BOUND = 4000
CREDIT_BOUND = 200  # from a credit return to the waiting TLP's header
QUIET_WINDOW = 300


# FAR CREDIT RETURN
@dataclass
class Policy:
    """How the far receiver hands consumed credit back: delay per TLP, credits per return, gap between returns."""

    delay: tuple = (2, 12)
    step: int = 0  # 0 returns everything that is due at once
    gap: tuple = (0, 0)


PROMPT = Policy()
SLOW = Policy(delay=(10, 60), step=1, gap=(5, 30))
SMALL_STEPS = Policy(delay=(4, 30), step=3, gap=(2, 20))


def credit_classes(fmt, kind):
    if (fmt, kind) in MEMORY_WRITES or (fmt, kind) in MESSAGE_TYPES:
        return "ph", "pd"
    if (fmt, kind) in COMPLETION_TYPES:
        return "cplh", "cpld"
    return "nph", "npd"


class FarCredits:
    """The far receiver of one side's TX, returning consumed credit by its own rule for each class.

    The controller holds every return it would make, and this class hands them back through the
    limit inputs. It runs inside the controller's per-cycle step, after TX has been sampled, so a
    return made in cycle R is seen by the bridge from the edge after R."""

    def __init__(self, env, side):
        self.env = env
        self.side = side
        self.ctrl = side.ctrl
        self.rng = env.rng
        self.policy = {kind: PROMPT for kind in CREDIT_CLASSES}
        self.owed = {kind: deque() for kind in CREDIT_CLASSES}  # [due cycle, credits]
        self.withheld = dict.fromkeys(CREDIT_CLASSES, 0)  # never returned, so the window narrows
        self.gives = dict.fromkeys(CREDIT_CLASSES, 0)
        self.next_return = dict.fromkeys(CREDIT_CLASSES, 0)
        self.held = set()
        self.returns = []  # (cycle, class, credits)
        self.exact = dict.fromkeys(CREDIT_CLASSES, 0)  # headers offered with exactly the credit they need
        self.grants_exhausted = 0  # cycles with every grant used and NP TLPs waiting in the controller
        self.in_tlp = False
        self.presented = False
        self.seen_limit = dict(self.ctrl.limit)
        self.seen_consumed = dict(self.ctrl.consumed)

        self.ctrl.return_delay = (0, 0)
        self.ctrl.hold_credits()
        inner = self.ctrl.step

        def step(cycle):
            inner(cycle)
            self.tick(cycle)

        self.ctrl.step = step

    # CONTROL
    def set_policy(self, policy, *kinds):
        for kind in kinds:
            self.policy[kind] = policy

    def hold(self, *kinds):
        self.held.update(kinds)

    def release(self, *kinds):
        self.held.difference_update(kinds)

    def give(self, kind, credits):
        """Return credits at the next cycle, held or not, taking them from what is owed first."""
        self.gives[kind] += credits

    def available(self, kind):
        mask = (1 << CREDIT_WIDTH[kind]) - 1
        return (self.ctrl.limit[kind] - self.ctrl.consumed[kind]) & mask

    def set_window(self, kind, window):
        """Make the credit the far side lets the bridge hold equal to window.

        Limits never shrink, so a smaller window takes effect as the excess is consumed and not returned."""
        held = self.available(kind) + self.owed_total(kind) + self.gives[kind] - self.withheld[kind]
        change = window - held
        if change < 0:
            self.withheld[kind] -= change
        else:
            cancel = min(change, self.withheld[kind])
            self.withheld[kind] -= cancel
            self.gives[kind] += change - cancel

    def owed_total(self, kind):
        return sum(credits for _, credits in self.owed[kind])

    def idle(self):
        return not self.held and not any(self.owed.values()) and not any(self.gives.values())

    def returned(self, kind, since):
        return [entry for entry in self.returns if entry[1] == kind and entry[0] >= since]

    # PER CYCLE
    def take_owed(self, kind, credits, due_only_by=None):
        taken = 0
        kept = deque()
        for item in self.owed[kind]:
            if taken < credits and (due_only_by is None or item[0] <= due_only_by):
                part = min(item[1], credits - taken)
                taken += part
                item[1] -= part
            if item[1]:
                kept.append(item)
        self.owed[kind] = kept
        return taken

    def tick(self, cycle):
        self.check_presented(cycle)

        for kind, credits in self.ctrl.held_returns:
            paid = min(credits, self.withheld[kind])
            self.withheld[kind] -= paid
            if credits > paid:
                self.owed[kind].append([cycle + self.rng.randint(*self.policy[kind].delay), credits - paid])
        self.ctrl.held_returns = []

        changed = False
        for kind in CREDIT_CLASSES:
            credits = 0
            if self.gives[kind]:
                credits = self.gives[kind]
                self.take_owed(kind, credits)
                self.gives[kind] = 0
            elif kind not in self.held and cycle >= self.next_return[kind] and self.owed[kind]:
                policy = self.policy[kind]
                want = self.rng.randint(1, policy.step) if policy.step else 1 << 20
                credits = self.take_owed(kind, want, due_only_by=cycle)
                if credits:
                    self.next_return[kind] = cycle + self.rng.randint(*policy.gap)
            if credits:
                self.ctrl.limit[kind] = (self.ctrl.limit[kind] + credits) % (1 << CREDIT_WIDTH[kind])
                self.returns.append((cycle, kind, credits))
                changed = True
        if changed:
            self.ctrl.drive_credits()

        if self.ctrl.grants == 0 and self.ctrl.pending_np:
            self.grants_exhausted += 1
        self.seen_limit = dict(self.ctrl.limit)
        self.seen_consumed = dict(self.ctrl.consumed)

    def check_presented(self, cycle):
        """A header offered on TX must fit the credit the bridge could see, even while tready is low."""
        bus = self.ctrl.tx_bus
        valid = bus.tvalid.value
        if not valid.is_resolvable or not int(valid):
            return
        ready = bus.tready.value.binstr == "1"
        if not self.in_tlp and not self.presented:
            self.presented = True
            data = bus.tdata.value
            if data.is_resolvable:
                dword = data.integer & 0xFFFFFFFF
                fmt, kind, length = dword >> 29, dword >> 24 & 0x1F, dword & 0x3FF
                header_class, data_class = credit_classes(fmt, kind)
                data_credits = ((length or 1024) + 3) // 4 if fmt & 0x2 else 0
                for credit_class, needed in ((header_class, 1), (data_class, data_credits)):
                    if not needed or self.ctrl.infinite[credit_class]:
                        continue
                    width = CREDIT_WIDTH[credit_class]
                    limit = self.seen_limit[credit_class]
                    consumed = self.seen_consumed[credit_class]
                    if (limit - (consumed + needed)) % (1 << width) > 1 << (width - 1):
                        self.env.scoreboard.error(
                            f"TX {self.side.name} cycle {cycle}: header {dword:08x} offered with limit {limit} "
                            f"and {consumed} {credit_class} credits consumed, it needs {needed}")
                    elif (limit - consumed) % (1 << width) == needed:
                        self.exact[credit_class] += 1
        if ready:
            self.in_tlp = bus.tlast.value.binstr != "1"
            self.presented = False


def install_far_credits(env):
    return {side.name: FarCredits(env, side) for side in env.sides}


# WAITING
async def wait_until(env, condition, limit, what):
    start = env.cycle
    while not condition():
        if env.cycle - start > limit:
            raise AssertionError(f"{what}: not seen within {limit} cycles")
        await RisingEdge(env.dut.i_clk)


async def give_and_wait(env, gate, kind, credits=None):
    """Return credits of one class (or release its hold) and give the cycle of the first return."""
    start = env.cycle
    if credits is None:
        gate.release(kind)
    else:
        gate.give(kind, credits)
    await wait_until(env, lambda: gate.returned(kind, start), 100, f"{kind} credit return")
    return gate.returned(kind, start)[0][0]


async def settle(env, gates, max_cycles=30_000):
    await env.quiesce(max_cycles)
    await wait_until(env, lambda: all(gate.idle() for gate in gates.values()), 3000, "every credit returned")


# REQUESTS
@dataclass
class Request:
    side: str
    kind: str
    tlp: object
    seen: list = field(default_factory=list)  # (header cycle, completion)

    @property
    def with_data(self):
        return WITH_DATA[self.kind]


class Requests:
    """Non-posted requests sent back to back, each completion recorded with the cycle of its header."""

    def __init__(self, env):
        self.env = env
        self.sent = []

    def issue(self, side, kind, rng):
        tlp = build_request(side, kind, rng)
        request = Request(side.name, kind, tlp)

        def deliver(completion):
            request.seen.append((side.ctrl.tx_log[-1][0] if completion is not None else None, completion))

        self.env.scoreboard.wait_completion(side.name, tlp.requester_id, tlp.tag, deliver)
        side.host.send(tlp)
        self.sent.append(request)
        return request

    def issue_mix(self, side, count, rng, kinds=REQUEST_KINDS, weights=None):
        weights = weights or [REQUEST_WEIGHTS[REQUEST_KINDS.index(kind)] for kind in kinds]
        return [self.issue(side, rng.choices(kinds, weights)[0], rng) for _ in range(count)]


def build_request(side, kind, rng):
    host = side.host
    if kind == "cfg_read":
        return host.config_tlp(TlpType.CFG_READ_0, rng.choice(CFG_READ_REGISTERS), be=rng.randrange(1, 16))
    if kind == "cfg_write":
        tlp = host.config_tlp(TlpType.CFG_WRITE_0, rng.choice(CFG_WRITE_REGISTERS), be=rng.randrange(1, 16))
        tlp.data = bytearray(rng.randbytes(4))
        return tlp

    if kind == "bar0_read":
        if rng.random() < 0.5:
            offset, length = rng.choice(BAR0_ONE_DW), 1
        else:
            offset, length = rng.choice(BAR0_TWO_DW), 2
        if rng.random() < 0.3:
            window = rng.randrange(2)
            offset = REG_SEG_TABLE[window] + 8 * rng.choice(list(SEGMENTS[window])) + 4 * rng.randrange(2 - length + 1)
        address = host.bars[0] + offset
    else:
        length = rng.randint(1, 32)
        start = rng.randrange(0, PAGE - 4 * length + 1, 4)
        # Reads of a valid segment are forwarded to the far side, so these stay local: no BAR hit or
        # an unprogrammed segment, both answered with UR
        if rng.random() < 0.5:
            address = rng.choice(NO_BAR) + start
        else:
            window = rng.randrange(2)
            address = host.bars[2 + 2 * window] + (UNPROGRAMMED[window] << SEG_SHIFTS[window]) + start

    tlp = host.memory_tlp(False, address)
    tlp.tag = host.allocate_tag()
    tlp.address = address
    tlp.length = length
    if length == 1:
        tlp.first_be, tlp.last_be = rng.randrange(0, 16), 0
    else:
        tlp.first_be, tlp.last_be = rng.choice(FIRST_BE), rng.choice(LAST_BE)
    tlp.tc = rng.randrange(8)
    tlp.attr = TlpAttr(rng.randrange(8) & (TlpAttr.RO | TlpAttr.NS | TlpAttr.IDO))
    return tlp


# WINDOW WRITES
def random_write(side, rng, max_bytes=256, max_credits=None):
    """A window write from side that stays in its page and needs at most max_credits of posted data."""
    window = rng.randrange(2)
    index = rng.choice(list(SEGMENTS[window]))
    lead = rng.randrange(4)
    limit = max_bytes - lead
    if max_credits is not None:
        limit = min(limit, 16 * max_credits - lead)
    roll = rng.random()
    if roll < 0.2:
        size = min(4 - lead, limit)
    elif roll < 0.35:
        size = limit
    else:
        size = rng.randint(1, limit)
    page = rng.randrange(0, 1 << min(SEG_SHIFTS[window], 24), PAGE)
    start = rng.randrange(0, PAGE - 256 + 1, 4) + lead
    offset = (index << SEG_SHIFTS[window]) + page + start
    return side.host.window_write(window, offset, rng.randbytes(size))


def data_credits(tlp):
    return (len(tlp.data) + 15) // 16


def tx_since(side, mark, completions=None, with_data=None):
    found = []
    for cycle, tlp in side.ctrl.tx_log[mark:]:
        if completions is not None and tlp.is_completion() != completions:
            continue
        if with_data is not None and bool(len(tlp.data)) != with_data:
            continue
        found.append((cycle, tlp))
    return found


def writes_since(side, mark):
    return [(cycle, tlp) for cycle, tlp in side.ctrl.tx_log[mark:] if tlp.fmt_type in WRITE_FORMS]


def check_once(requests, what):
    for request in requests:
        assert len(request.seen) == 1, \
            f"{what}: {request.kind} tag {request.tlp.tag} on side {request.side} got {len(request.seen)} completions"
        completion = request.seen[0][1]
        assert bool(len(completion.data)) == request.with_data, \
            f"{what}: {request.kind} tag {request.tlp.tag} answered by {completion.summary()}"


# SET-UP
async def start(dut, seed, watchdog, credits, tx_pause=0.3, rx_gaps=0.0, infinite=False):
    env = Env(dut, seed=seed, watchdog=watchdog)
    env.backpressure(tx_pause=tx_pause, rx_gaps=rx_gaps)
    for side in env.sides:
        side.ctrl.set_credits(infinite=infinite, **credits)
    await env.reset()
    gates = install_far_credits(env)
    await env.enumerate()
    for side in env.sides:
        for window, table in SEGMENTS.items():
            for index, base in table.items():
                await env.program_segment(side, window, index, base ^ (0x1000_0000 if side.name == "B" else 0))
    await settle(env, gates)
    return env, gates


# COMPLETION CREDIT TESTS
async def completion_round(env, gates, requests, number, rx_gaps):
    """Random mix on both sides at once under small CPLH and CPLD windows, slow or held returns."""
    rng = env.rng
    holders = []
    for side in env.sides:
        gate = gates[side.name]
        windows = {"cplh": rng.randint(2, 4), "cpld": rng.randint(1, 3)}
        for kind, window in windows.items():
            gate.set_window(kind, window)
            if rng.random() < 0.5:
                gate.set_policy(SLOW, kind)
                rule = "slow"
            else:
                gate.set_policy(Policy(delay=(4, 20), step=rng.randint(1, 2), gap=(10, 40)), kind)
                delay, hold = rng.randint(0, 300), rng.randint(300, 900)
                holders.append(cocotb.start_soon(hold_then_release(env, gate, kind, delay, hold)))
                rule = f"held {hold} cycles"
            env.log.info("round %d: TX %s %s window %d, %s", number, side.name, kind, window, rule)
        side.ctrl.rx_gaps(rx_gaps)

    marks = {side.name: len(side.ctrl.tx_log) for side in env.sides}
    round_requests = {}
    for side in env.sides:
        round_requests[side.name] = requests.issue_mix(side, rng.randint(90, 130), rng)
        for _ in range(30):
            random_write(side.peer, rng)
    for task in holders:
        await task
    await settle(env, gates)

    for side in env.sides:
        sent = round_requests[side.name]
        check_once(sent, f"round {number}")
        completions = tx_since(side, marks[side.name], completions=True)
        assert len(completions) == len(sent), \
            f"round {number}: TX {side.name} carried {len(completions)} completions for {len(sent)} requests"


async def hold_then_release(env, gate, kind, delay, hold):
    await env.cycles(delay)
    gate.hold(kind)
    await env.cycles(hold)
    gate.release(kind)


async def data_credit_at_zero(env, gates, requests, side):
    """CPLD held at zero with CPLH open: completions without data leave, those with data wait for each credit."""
    rng = env.rng
    gate = gates[side.name]
    gate.set_policy(PROMPT, "cplh", "cpld")
    gate.set_window("cplh", 4)
    await settle(env, gates)
    gate.hold("cpld")

    # use up the data credit
    count = gate.available("cpld")
    mark = len(side.ctrl.tx_log)
    first = [requests.issue(side, "cfg_read", rng) for _ in range(count)]
    await wait_until(env, lambda: all(request.seen for request in first), ARRIVAL_BOUND,
                     f"TX {side.name}: {count} completions using the data credit")
    assert gate.available("cpld") == 0, f"TX {side.name}: {gate.available('cpld')} CPLD credits left"

    # completions without data keep leaving
    start = env.cycle
    mark = len(side.ctrl.tx_log)
    bare = requests.issue_mix(side, 40, rng, kinds=("cfg_write", "refused_read"))
    await wait_until(env, lambda: all(request.seen for request in bare), ARRIVAL_BOUND,
                     f"TX {side.name}: 40 completions without data while CPLD is zero")
    assert not gate.returned("cpld", start), "CPLD credit came back while it was held"
    assert not tx_since(side, mark, completions=True, with_data=True)
    env.log.info("TX %s: 40 completions without data left in %d cycles with CPLD at zero", side.name, env.cycle - start)

    # completions with data wait
    mark = len(side.ctrl.tx_log)
    lead = requests.issue_mix(side, rng.randint(2, 4), rng, kinds=("cfg_write", "refused_read"))
    blocked = [requests.issue(side, rng.choice(("cfg_read", "bar0_read")), rng)]
    blocked += requests.issue_mix(side, 16, rng)
    await wait_until(env, lambda: all(request.seen for request in lead), ARRIVAL_BOUND,
                     f"TX {side.name}: completions without data ahead of the first one with data")
    await env.cycles(QUIET_WINDOW)
    early = tx_since(side, mark, completions=True, with_data=True)
    assert not early, f"TX {side.name}: {early[0][1].summary()} left at cycle {early[0][0]} with CPLD at zero"
    behind = [request for request in blocked if not request.with_data and request.seen]
    env.log.info("TX %s: %d of %d completions without data queued behind a waiting one with data have left",
                 side.name, len(behind), sum(not request.with_data for request in blocked))

    waiting = sum(request.with_data for request in blocked)
    for number in range(waiting):
        given = await give_and_wait(env, gate, "cpld", 1)
        await wait_until(env, lambda: len(tx_since(side, mark, completions=True, with_data=True)) > number,
                         CREDIT_BOUND, f"TX {side.name}: completion with data after CPLD credit {number + 1}")
        cycle, tlp = tx_since(side, mark, completions=True, with_data=True)[number]
        assert cycle > given, f"TX {side.name}: {tlp.summary()} at cycle {cycle}, credit returned at {given}"
        await env.cycles(40)
        out = len(tx_since(side, mark, completions=True, with_data=True))
        assert out == number + 1, f"TX {side.name}: {out} completions with data after {number + 1} CPLD credits"

    gate.release("cpld")
    await settle(env, gates)
    check_once(first + bare + lead + blocked, f"TX {side.name} CPLD at zero")


async def header_credit_at_zero(env, gates, requests, side):
    """CPLH held at zero: no completion leaves, while window writes from the other side keep flowing."""
    rng = env.rng
    gate = gates[side.name]
    gate.set_policy(PROMPT, "cplh", "cpld", "ph", "pd")
    await settle(env, gates)
    gate.hold("cplh")

    count = gate.available("cplh")
    first = [requests.issue(side, "cfg_write", rng) for _ in range(count)]
    await wait_until(env, lambda: all(request.seen for request in first), ARRIVAL_BOUND,
                     f"TX {side.name}: {count} completions using the header credit")
    assert gate.available("cplh") == 0, f"TX {side.name}: {gate.available('cplh')} CPLH credits left"

    mark = len(side.ctrl.tx_log)
    exhausted = gate.grants_exhausted
    held = requests.issue_mix(side, 40, rng)
    writes = [random_write(side.peer, rng) for _ in range(40)]
    await wait_until(env, lambda: len(writes_since(side, mark)) >= len(writes), ARRIVAL_BOUND,
                     f"TX {side.name}: 40 window writes from side {side.peer.name} with CPLH at zero")
    await env.cycles(100)
    early = tx_since(side, mark, completions=True)
    assert not early, f"TX {side.name}: {early[0][1].summary()} left at cycle {early[0][0]} with CPLH at zero"
    assert gate.grants_exhausted > exhausted, \
        f"side {side.name}: the local completion queue never filled (grants never ran out)"

    released = await give_and_wait(env, gate, "cplh")
    await settle(env, gates)
    late = tx_since(side, mark, completions=True)
    assert len(late) == len(held)
    assert min(cycle for cycle, _ in late) > released
    check_once(first + held, f"TX {side.name} CPLH at zero")


@cocotb.test()
async def test_completion_credits_tight_mixed(dut):
    tight = {"ph": 8, "pd": 64, "nph": 32, "npd": 64, "cplh": 4, "cpld": 3}
    env, gates = await start(dut, "completion_credits_saffron", watchdog=60_000, credits=tight)
    requests = Requests(env)

    for number in range(4):
        await completion_round(env, gates, requests, number, rx_gaps=0.2 if number == 3 else 0.0)
    for side in env.sides:
        gate = gates[side.name]
        side.ctrl.rx_gaps(0)
        env.log.info("TX %s: completions offered with exactly the credit they need: %d CPLH, %d CPLD; "
                     "%d cycles with every grant in use", side.name, gate.exact["cplh"], gate.exact["cpld"],
                     gate.grants_exhausted)
        assert gate.grants_exhausted, f"side {side.name}: the local completion queue never filled"
        for kind in ("cplh", "cpld"):
            assert gate.exact[kind], f"TX {side.name}: no completion was offered with exactly the {kind} it needs"

    for side in env.sides:
        await data_credit_at_zero(env, gates, requests, side)
    for side in env.sides:
        await header_credit_at_zero(env, gates, requests, side)

    await settle(env, gates)
    env.check()


# POSTED CREDIT TESTS
async def posted_round(env, gates, number, directions, pd_windows, max_credits=None, count=120):
    """Random window writes toward each far side under small PH and PD windows returned in small steps."""
    rng = env.rng
    marks = {}
    sent = {}
    exact = {}
    for near in directions:
        far = near.peer
        gate = gates[far.name]
        gate.set_policy(SMALL_STEPS, "ph", "pd")
        windows = {"ph": rng.randint(1, 3), "pd": rng.randint(*pd_windows)}
        for kind, window in windows.items():
            gate.set_window(kind, window)
        env.log.info("round %d: TX %s windows %s", number, far.name, windows)
        marks[far.name] = len(far.ctrl.tx_log)
        exact[far.name] = gate.exact["pd"]
        sent[far.name] = [random_write(near, rng, max_credits=max_credits) for _ in range(count)]
    await settle(env, gates)

    for near in directions:
        far = near.peer
        out = writes_since(far, marks[far.name])
        split = far.state.max_payload == 128
        expected = sum(2 if split and tlp.length > 32 else 1 for tlp in sent[far.name])
        assert len(out) == expected, f"round {number}: TX {far.name} carried {len(out)} writes, expected {expected}"
        offered = gates[far.name].exact["pd"] - exact[far.name]
        env.log.info("round %d: TX %s, %d writes, largest %d PD credits, %d offered with exactly the PD they need",
                     number, far.name, len(out), max(data_credits(tlp) for _, tlp in out), offered)
        assert offered, f"round {number}: TX {far.name} never offered a write with exactly the PD credit it needs"


async def write_waits_until_it_fits(env, gates, near):
    """Hold PD returns, leave the window one short of the next write, and return it a credit at a time."""
    rng = env.rng
    far = near.peer
    gate = gates[far.name]
    gate.set_policy(PROMPT, "ph", "pd")
    gate.set_window("ph", 3)
    await settle(env, gates)
    window = gate.available("pd")
    assert window >= 16, f"TX {far.name}: PD window {window} cannot take a 256-byte write"
    gate.hold("pd")

    fill = rng.randint(max(1, window - 15), 16)
    rest = window - fill
    need = rng.randint(rest + 1, 16)
    mark = len(far.ctrl.tx_log)
    sizes = (rng.randint(16 * fill - 15, 16 * fill), rng.randint(16 * need - 15, 16 * need))
    for size in sizes:
        near.host.window_write(0, (1 << SEG_SHIFTS[0]) + 0x3000 + rng.randrange(0, 8) * 0x100, rng.randbytes(size))
    tail = [random_write(near, rng) for _ in range(3)]
    await wait_until(env, lambda: len(writes_since(far, mark)) >= 1, ARRIVAL_BOUND, f"TX {far.name}: first write")
    await env.cycles(QUIET_WINDOW)
    out = writes_since(far, mark)
    assert len(out) == 1, f"TX {far.name}: {len(out)} writes with {rest} PD credits left and {need} needed"
    assert gate.available("pd") == rest

    for credit in range(need - rest):
        given = await give_and_wait(env, gate, "pd", 1)
        if rest + credit + 1 < need:
            await env.cycles(rng.randint(30, 60))
            out = writes_since(far, mark)
            assert len(out) == 1, \
                f"TX {far.name}: write needing {need} PD left at cycle {out[1][0]} with {rest + credit + 1}"
        else:
            await wait_until(env, lambda: len(writes_since(far, mark)) >= 2, CREDIT_BOUND,
                             f"TX {far.name}: write needing {need} PD once it fits")
            cycle, tlp = writes_since(far, mark)[1]
            assert data_credits(tlp) == need
            assert cycle > given, f"TX {far.name}: write at cycle {cycle}, last credit returned at {given}"
            env.log.info("TX %s: write needing %d PD waited with %d and left %d cycles after the credit that fit it",
                         far.name, need, rest, cycle - given)

    gate.release("pd")
    await settle(env, gates)
    assert len(writes_since(far, mark)) == 2 + len(tail)


@cocotb.test()
async def test_posted_credits_tight_mixed_sizes(dut):
    tight = {"ph": 3, "pd": 20, "nph": 32, "npd": 64}
    env, gates = await start(dut, "posted_credits_tamarind", watchdog=60_000, credits=tight, rx_gaps=0.2,
                             infinite=["cplh", "cpld"])

    # far MPS 256: writes of up to 256 bytes need a window of at least 16
    await posted_round(env, gates, 0, env.sides, (16, 20))
    # small windows with writes that fit them
    await posted_round(env, gates, 1, env.sides, (4, 15), max_credits=4)
    await posted_round(env, gates, 2, env.sides, (8, 15), max_credits=8)

    # side B at MPS 128: writes from A leave in parts of at most 8 credits
    control = env.b.state.device_control & ~(0x7 << DEVCTL_MPS_SHIFT)
    await env.b.host.cfg_write(CFG_DEVICE_CONTROL, control)
    await posted_round(env, gates, 3, [env.a], (8, 12))
    await env.b.host.cfg_write(CFG_DEVICE_CONTROL, control | 1 << DEVCTL_MPS_SHIFT)

    for side in env.sides:
        gates[side.peer.name].set_window("pd", 20)
        await write_waits_until_it_fits(env, gates, side)

    await settle(env, gates)
    env.check()
