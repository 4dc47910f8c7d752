import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.types import LogicArray
from cocotb.triggers import FallingEdge, Timer

from alloc_model import CLOSING, FREE, OWNED, AllocatorModel, Inputs, Seen, bits

AGING_LIMIT = 4
HOLD_LIMIT = 4  # cycles an owner may hold an output in the fair runs
SEED_BASE = int(os.environ.get("ALLOC_SEED", "1"))
LENGTH_SCALE = float(os.environ.get("ALLOC_LENGTH", "1"))


def grant_bound(n, aging=AGING_LIMIT, hold=HOLD_LIMIT, falls=0):
    """Cycles from a request being loaded and armed to its grant being seen.

    Intake passes it over at most n - 1 times. Once listed, at most n - 1 older entries and
    aging + 2 younger high entries (the count, plus the selection already registered and one
    more where promotion lands a cycle late) are granted ahead of it. Each of those can hold
    the watched port for a grant cycle, hold cycles and one select cycle, and the port can be
    held once more when the request arrives. A link fall can waste one selection.
    """
    ahead = (n - 1) + aging + 2
    return n + (hold + 1) + ahead * (hold + 2) + 2 + falls


# BENCH
class Bench:
    def __init__(self, dut, watchdog):
        self.dut = dut
        self.n = len(dut.load_i)
        self.width = max(1, (self.n - 1).bit_length())
        self.full = (1 << self.n) - 1
        self.watchdog = watchdog
        self.model = AllocatorModel(self.n, AGING_LIMIT)
        self.cycle = 0
        self.total = 0
        self.enable = self.full
        self.up = self.full
        self.arm = 0
        self.previous = None
        self.previous_up = self.full
        self.enables = []  # port enables of the last three cycles
        self.seen = None
        self.grants = []
        self.invalids = []
        self.peak_states = 0
        self.slot_mask = [0] * self.n
        self.slot_loaded = [False] * self.n
        self.decided = None
        self.parity_err = getattr(dut, "parity_err_o", None)  # the proof wrapper has no such port
        self.clear_upsets()
        self.clear_pulses()

    def clear_upsets(self):
        self.upsets = dict(select_upset=False, link_upset=False, mask_upset=0)

    def clear_pulses(self):
        self.load = 0
        self.masks = [0] * self.n
        self.high = 0
        self.withdraw = 0
        self.release = 0
        self.close = 0

    # STIMULUS
    def request(self, i, mask, high=False):
        self.load |= 1 << i
        self.masks[i] = mask
        if high:
            self.high |= 1 << i

    def drop(self, i):
        self.withdraw |= 1 << i

    def effective_arm(self):
        # An input that owns an output has a busy forward side, so its arm is held low.
        owners = 0
        if self.seen is not None:
            for p in bits(self.seen.owned):
                owners |= 1 << self.seen.owner[p]
        return self.arm & ~owners

    def drive(self):
        d = self.dut
        d.load_i.value = self.load
        d.mask_i.value = sum(self.masks[i] << (i * self.n) for i in range(self.n))
        d.high_prio_i.value = self.high
        d.arm_i.value = self.effective_arm()
        d.withdraw_i.value = self.withdraw
        d.port_enable_i.value = self.enable
        d.link_up_i.value = self.up
        d.out_release_i.value = self.release
        d.out_close_i.value = self.close

    # OBSERVATION
    def read(self, handle, name):
        value = handle.value
        if not value.is_resolvable:
            raise AssertionError(f"cycle {self.cycle}: {name} is not a known value ({value})")
        return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)

    def sample(self):
        # The response carries no port. The port granted to an input is the output it owns,
        # and the bench checks elsewhere that an input never owns two.
        d = self.dut
        n, w = self.n, self.width
        field = (1 << w) - 1
        owners = self.read(d.out_owner_o, "out_owner_o")
        owned = self.read(d.out_owned_o, "out_owned_o")
        owner = [owners >> (p * w) & field for p in range(n)]
        held = [0] * n
        for p in reversed(range(n)):
            if owned >> p & 1 and owner[p] < n:
                held[owner[p]] = p
        if self.parity_err is not None:
            # Upsets are injected after this sample, so no check may fail here.
            flagged = self.read(self.parity_err, "parity_err_o")
            assert flagged == 0, f"cycle {self.cycle}: parity_err_o raised without an upset"
        return Seen(
            grant=self.read(d.grant_o, "grant_o"),
            port=tuple(held),
            invalid=self.read(d.invalid_o, "invalid_o"),
            retry=self.read(d.retry_o, "retry_o"),
            owned=owned,
            closing=self.read(d.out_closing_o, "out_closing_o"),
            owner=tuple(owner),
            tmr_err=self.read(d.tmr_err_o, "tmr_err_o"),
        )

    def note(self, seen):
        # Checks made straight from the interface rules, beside the model comparison.
        previous = self.previous
        assert bin(seen.grant).count("1") <= 1, f"cycle {self.cycle}: several grants {seen.grant:#x}"
        for i in bits(seen.grant):
            port = seen.port[i]
            assert port < self.n, f"cycle {self.cycle}: grant to port {port}"
            assert self.decided is not None, f"cycle {self.cycle}: grant in the first cycle after reset"
            loaded, mask = self.decided
            assert mask[i] >> port & 1, (
                f"cycle {self.cycle}: input {i} granted port {port} outside its mask {mask[i]:#x}"
            )
            assert loaded[i], f"cycle {self.cycle}: grant to empty slot {i}"
            if len(self.enables) >= 2:
                assert self.enables[-2] >> port & 1, f"cycle {self.cycle}: port {port} disabled at selection"
            if previous is not None:
                busy = (previous.owned | previous.closing) >> port & 1
                assert not busy, f"cycle {self.cycle}: port {port} granted while owned or closing"
                assert self.previous_up >> port & 1, f"cycle {self.cycle}: port {port} granted while down"
            assert seen.owned >> port & 1 and seen.owner[port] == i, (
                f"cycle {self.cycle}: grant of {port} to {i} not shown as ownership"
            )
            self.grants.append((self.cycle, i, port))
        for i in bits(seen.invalid):
            self.invalids.append((self.cycle, i))
        assert seen.owned & seen.closing == 0, f"cycle {self.cycle}: output both owned and closing"
        held = [seen.owner[p] for p in bits(seen.owned)]
        assert len(held) == len(set(held)), f"cycle {self.cycle}: an input owns two outputs {held}"
        for i in bits(seen.grant | seen.invalid | seen.retry):
            self.slot_loaded[i] = False
        self.previous = seen
        self.seen = seen

    def check_assertions(self):
        if hasattr(self.dut, "sva_errors"):
            errors = int(self.dut.sva_errors.value)
            assert errors == 0, f"cycle {self.cycle}: {errors} assertion failures in the wrapper"

    # CLOCK
    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk_i, 10, unit="ns").start())
        await self.reset()

    async def reset(self, cycles=3):
        self.dut.rst_ni.value = 0
        self.clear_pulses()
        self.seen = None
        self.arm = 0
        self.enable = self.full
        self.up = self.full
        self.drive()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
            seen = self.sample()
            quiet = seen.grant | seen.invalid | seen.retry | seen.owned | seen.closing | seen.tmr_err
            assert quiet == 0, f"outputs not cleared in reset: {seen}"
        self.dut.rst_ni.value = 1
        self.model.reset()
        self.cycle = 0
        self.enables = []
        self.previous = None
        self.decided = None
        self.slot_mask = [0] * self.n
        self.slot_loaded = [False] * self.n
        seen = self.sample()
        self.note(seen)
        self.model.check(seen)

    async def step(self):
        inputs = Inputs(
            load=self.load,
            mask=tuple(self.masks),
            high=self.high,
            arm=self.effective_arm(),
            withdraw=self.withdraw,
            enable=self.enable,
            up=self.up,
            release=self.release,
            close=self.close,
            **self.upsets,
        )
        self.clear_upsets()
        self.decided = (list(self.slot_loaded), list(self.slot_mask))
        for i in bits(self.withdraw):
            self.slot_loaded[i] = False
        for i in bits(self.load):
            self.slot_loaded[i] = True
            self.slot_mask[i] = self.masks[i]
        self.drive()
        self.model.step(inputs)
        self.peak_states = max(self.peak_states, len(self.model.states))
        self.previous_up = self.up
        self.enables = self.enables[-2:] + [self.enable]
        self.clear_pulses()
        await FallingEdge(self.dut.clk_i)
        self.cycle += 1
        self.total += 1
        assert self.total <= self.watchdog, f"cycle watchdog: {self.watchdog} cycles passed"
        seen = self.sample()
        self.note(seen)
        self.model.check(seen)
        self.check_assertions()
        return seen

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def until_grant(self, i, limit):
        for _ in range(limit):
            if self.seen.grant >> i & 1:
                return self.cycle, self.seen.port[i]
            await self.step()
        if self.seen.grant >> i & 1:
            return self.cycle, self.seen.port[i]
        raise AssertionError(f"cycle {self.cycle}: input {i} not granted within {limit} cycles")

    def granted_since(self, start, i=None):
        return [g for g in self.grants if g[0] >= start and (i is None or g[1] == i)]

    async def free_all(self):
        """Release every owned or closing output and wait until the allocator shows none."""
        for _ in range(8):
            busy = self.seen.owned | self.seen.closing
            if not busy:
                return
            self.release = busy
            await self.step()
        raise AssertionError("outputs not released")

    # UPSETS
    def handle(self, path):
        node = self.dut
        for name in path.split("."):
            index = None
            if name.endswith("]"):
                name, index = name[:-1].split("[")
            try:
                node = getattr(node, name)
                if index is not None:
                    node = node[int(index)]
            except (AttributeError, IndexError, KeyError):
                raise AssertionError(f"{path} is not visible in {self.dut._path}") from None
        return node

    async def flip(self, path, bit):
        """Invert one bit of a register between a falling and the next rising edge.

        Returns parity_err_o as it reads once the flip has settled.
        """
        if self.parity_err is None:
            raise AssertionError("the design under test has no parity_err_o")
        handle = self.handle(path)
        text = list(str(handle.value))
        position = len(text) - 1 - bit
        if text[position] not in "01":
            raise AssertionError(f"cycle {self.cycle}: bit {bit} of {path} is not a known value")
        text[position] = "1" if text[position] == "0" else "0"
        handle.value = LogicArray("".join(text))
        await Timer(1, "ns")
        return self.read(self.parity_err, "parity_err_o")


# RANDOM TRAFFIC
class Agent:
    def __init__(self):
        self.loaded = False
        self.owns = None
        self.busy_until = 0
        self.withdrew_at = None
        self.wait_start = None


class Output:
    def __init__(self):
        self.state = FREE
        self.owner = None
        self.drop = False
        self.end = 0
        self.deadline = None


def mask_groups(n):
    if n <= 4:
        return [[1, 2], [2, 3], [1, 2, 3], [0, 1, 2, 3], [1, 3]]
    return [[1, 2, 3, 4], [3, 4, 5, 6], [5, 6, 7, 8], [9, 10, 11, 12], [11, 12, 13, 14, 15, 16],
            list(range(1, n)), [0, 8, 16]]


class Traffic:
    def __init__(self, bench, rng, load=0.2, high=0.3, withdraw=0.005, abandon=0.01, hold=(0, 12),
                 link=0.0, enable=0.0, intake=None, race=0.02, fair=False):
        self.bench = bench
        self.rng = rng
        self.n = bench.n
        self.rates = dict(load=load, high=high, withdraw=withdraw, abandon=abandon, link=link,
                          enable=enable, race=race)
        self.hold = hold
        self.intake_limit = intake if intake is not None else (1 if bench.n > 4 else bench.n)
        self.carry = 0
        self.incoming = 0
        self.fair = fair
        self.agents = [Agent() for _ in range(self.n)]
        self.reissue = [None] * self.n  # request refused with retry, to be issued again
        self.outputs = [Output() for _ in range(self.n)]
        self.groups = mask_groups(self.n)
        self.stats = dict(grants=0, invalids=0, withdraws=0, races=0, closes=0, releases=0,
                          link_falls=0, disables=0, longest_wait=0, loads=0, retries=0)
        self.issued = [None] * self.n  # mask and priority of each loaded request

    def pick_mask(self, i):
        rng = self.rng
        choice = rng.random()
        if choice < 0.35:
            ports = [rng.randrange(self.n)]
        elif choice < 0.85:
            ports = rng.choice(self.groups)
        else:
            ports = [p for p in range(self.n) if rng.random() < 0.3]
        mask = sum(1 << p for p in ports)
        if i == 0:
            mask &= ~1
        return mask & self.bench.enable

    def abandon(self, port, cycle):
        out = self.outputs[port]
        if out.drop:
            self.bench.release |= 1 << port
            out.state, out.owner = FREE, None
            self.stats["releases"] += 1
        else:
            # The EEP is written a cycle after the close at the earliest.
            self.bench.close |= 1 << port
            out.state = CLOSING
            out.end = cycle + self.rng.randint(1, 3)
            if out.deadline is not None:
                out.end = max(cycle + 1, min(out.end, out.deadline))
            self.stats["closes"] += 1

    def plan(self):
        bench, rng, rates = self.bench, self.rng, self.rates
        seen, cycle = bench.seen, bench.cycle
        granted_now = set()

        # RESPONSES
        for i in bits(seen.grant):
            port = seen.port[i]
            agent, out = self.agents[i], self.outputs[port]
            out.state, out.owner, out.drop = OWNED, i, not bench.up >> port & 1
            out.end = cycle + rng.randint(*self.hold)
            out.deadline = cycle + HOLD_LIMIT - 1 if self.fair else None
            agent.loaded = False
            self.stats["grants"] += 1
            if agent.wait_start is not None:
                self.stats["longest_wait"] = max(self.stats["longest_wait"], cycle - agent.wait_start)
                if self.fair:
                    bound = grant_bound(self.n)
                    assert cycle - agent.wait_start <= bound, (
                        f"cycle {cycle}: input {i} waited {cycle - agent.wait_start} cycles, bound {bound}"
                    )
            agent.wait_start = None
            if agent.withdrew_at is not None and agent.withdrew_at >= cycle - 1:
                self.stats["races"] += 1
                self.abandon(port, cycle)
                agent.busy_until = cycle + rng.randint(1, 4)
            else:
                agent.owns = port
                granted_now.add(i)
        for i in bits(seen.retry):
            self.reissue[i] = self.issued[i]
            self.stats["retries"] += 1
        for i in bits(seen.invalid | seen.retry):
            agent = self.agents[i]
            agent.loaded = False
            agent.wait_start = None
            agent.busy_until = cycle + rng.randint(1, 6)
            self.stats["invalids"] += 1

        # PORT STATE
        if not self.fair:
            for p in range(1, self.n):
                if rng.random() < rates["link"]:
                    bench.up ^= 1 << p
                    if not bench.up >> p & 1:
                        self.stats["link_falls"] += 1
                if rng.random() < rates["enable"]:
                    bench.enable ^= 1 << p
                    if not bench.enable >> p & 1:
                        self.stats["disables"] += 1

        # OUTPUTS
        for p, out in enumerate(self.outputs):
            if out.state == OWNED and not bench.up >> p & 1:
                out.drop = True
            if out.state == OWNED:
                owner = self.agents[out.owner]
                if cycle >= out.end:
                    bench.release |= 1 << p
                    out.state, out.owner = FREE, None
                    owner.owns = None
                    owner.busy_until = cycle + 1
                    self.stats["releases"] += 1
                elif rng.random() < rates["abandon"] and (out.deadline is None or cycle < out.deadline):
                    owner.owns = None
                    owner.busy_until = cycle + rng.randint(1, 6)
                    self.abandon(p, cycle)
            elif out.state == CLOSING and not bench.close >> p & 1:
                # a close given in this same cycle is released at the earliest in the next
                if cycle >= out.end or not bench.up >> p & 1:
                    bench.release |= 1 << p
                    out.state, out.owner = FREE, None
                    self.stats["releases"] += 1

        # INPUTS
        for i, agent in enumerate(self.agents):
            port = seen.port[i]
            still_owned = self.outputs[port].state == OWNED and self.outputs[port].owner == i
            if i in granted_now and still_owned and rng.random() < rates["race"]:
                # Timeout in the cycle the grant is seen: withdraw and answer the grant with abandon.
                bench.drop(i)
                agent.owns = None
                agent.busy_until = cycle + rng.randint(1, 4)
                self.abandon(port, cycle)
                self.stats["races"] += 1
            elif agent.loaded and rng.random() < rates["withdraw"]:
                bench.drop(i)
                agent.loaded = False
                agent.wait_start = None
                agent.withdrew_at = cycle
                agent.busy_until = cycle + rng.randint(1, 6)
                self.stats["withdraws"] += 1

        # INTAKE LIMIT
        # Slots that meet at the intake are counted, and the bench holds back loads and arms so
        # that no more than intake_limit wait there in one cycle. Past one, the model follows
        # every admission order, and their number grows as a factorial.
        waiting = self.carry + self.incoming
        for i, agent in enumerate(self.agents):
            forward_free = agent.owns is None and cycle >= agent.busy_until
            if agent.loaded and forward_free and not bench.arm >> i & 1:
                if waiting < self.intake_limit:
                    waiting += 1
                    bench.arm |= 1 << i
                    agent.wait_start = cycle
        self.carry = max(0, waiting - 1)
        self.incoming = 0
        for i, agent in enumerate(self.agents):
            forward_free = agent.owns is None and cycle >= agent.busy_until
            if agent.loaded or bench.withdraw >> i & 1:
                pass
            elif self.reissue[i] is None and rng.random() >= rates["load"]:
                pass
            elif not forward_free or self.carry + self.incoming < self.intake_limit:
                if self.reissue[i] is not None:
                    mask, high = self.reissue[i]
                    self.reissue[i] = None
                else:
                    mask = self.pick_mask(i)
                    high = mask != 0 and rng.random() < rates["high"]
                    self.stats["loads"] += mask != 0
                if mask:
                    bench.request(i, mask, high)
                    self.issued[i] = (mask, high)
                    agent.loaded = True
                    if forward_free:
                        self.incoming += 1
                        agent.wait_start = cycle + 1
            if not agent.loaded or bench.load >> i & 1:
                bench.arm = bench.arm | (1 << i) if forward_free else bench.arm & ~(1 << i)
            elif bench.arm >> i & 1 and not forward_free:
                raise AssertionError(f"cycle {cycle}: input {i} armed while its forward side is busy")

    async def run(self, cycles):
        for _ in range(cycles):
            self.plan()
            await self.bench.step()
        return self.stats


def scaled(cycles):
    return max(200, int(cycles * LENGTH_SCALE))


# DIRECTED TESTS
@cocotb.test()
async def test_path_latency(dut):
    """Load in cycle 0 with idle outputs gives the grant in cycle 4."""
    bench = Bench(dut, watchdog=400)
    await bench.start()
    n = bench.n
    cases = [(1, 2), (2, 3), (3, 1), (0, 1), (1, 0), (n - 1, n - 2)]
    for i, port in cases:
        bench.arm = 1 << i
        bench.request(i, 1 << port)
        start = bench.cycle
        await bench.step()
        cycle, got = await bench.until_grant(i, 8)
        assert (cycle - start, got) == (4, port), f"input {i} port {port}: grant {got} after {cycle - start}"
        assert bench.seen.owned >> port & 1 and bench.seen.owner[port] == i
        bench.arm = 0
        await bench.idle(2)
        await bench.free_all()
        await bench.idle(2)

    # arm after load
    bench.request(2, 1 << 1)
    await bench.idle(3)
    bench.arm = 1 << 2
    start = bench.cycle
    await bench.step()
    cycle, _ = await bench.until_grant(2, 8)
    assert cycle - start == 3, f"grant {cycle - start} cycles after arm, expected 3"


@cocotb.test()
async def test_one_grant_per_cycle(dut):
    """Queued requests for distinct free ports are granted in consecutive cycles."""
    bench = Bench(dut, watchdog=600)
    await bench.start()
    n = bench.n
    bench.arm = bench.full

    # staggered loads
    start = bench.cycle
    for i in range(n):
        bench.request(i, 1 << ((i + 1) % n))
        await bench.step()
    await bench.idle(6)
    cycles = sorted(g[0] for g in bench.granted_since(start))
    assert cycles == list(range(start + 4, start + 4 + n)), f"grant cycles {cycles}"
    await bench.free_all()
    await bench.idle(3)

    # loaded together, as many as the model can follow in every intake order
    together = min(n, 7)
    start = bench.cycle
    for i in range(together):
        bench.request(i, 1 << ((i + 2) % n))
    await bench.idle(together + 8)
    cycles = sorted(g[0] for g in bench.granted_since(start))
    assert cycles == list(range(start + 4, start + 4 + together)), f"grant cycles {cycles}"
    await bench.free_all()
    await bench.idle(3)

    # port granted this cycle masked from the select stage
    bench.up = bench.full & ~0b1110
    for i, port in enumerate([1, 1, 2, 3]):
        bench.request(i, 1 << port)
        await bench.step()
    await bench.idle(3)
    assert not bench.granted_since(bench.cycle - 8), "grant while ports were down"
    bench.up = bench.full
    start = bench.cycle
    await bench.idle(8)
    got = [(g[0] - start, g[1], g[2]) for g in bench.granted_since(start)]
    assert got == [(3, 0, 1), (4, 2, 2), (5, 3, 3)], f"grants {got}"
    await bench.free_all()
    cycle, port = await bench.until_grant(1, 8)
    assert port == 1


async def withdraw_case(bench, offset, port=2, i=1, other=None):
    """Load input i at cycle c and withdraw it at c + offset; other, if given, loads the same port at c + 1."""
    bench.arm = (1 << i) | ((1 << other) if other is not None else 0)
    start = bench.cycle
    for k in range(10):
        if k == 0:
            bench.request(i, 1 << port)
        if k == 1 and other is not None:
            bench.request(other, 1 << port)
        if k == offset:
            bench.drop(i)
        for j in bits(bench.seen.grant):
            if j == i and k >= offset:
                bench.close |= 1 << bench.seen.port[j]
        await bench.step()
    got = [(g[0] - start, g[1], g[2]) for g in bench.granted_since(start)]
    bench.arm = 0
    await bench.idle(2)
    await bench.free_all()
    await bench.idle(2)
    return got


@cocotb.test()
async def test_withdraw_stages(dut):
    """A withdrawal against every stage, and the grant winning in the grant cycle."""
    bench = Bench(dut, watchdog=800)
    await bench.start()

    # loaded, not armed
    bench.request(1, 1 << 2)
    await bench.idle(2)
    bench.drop(1)
    await bench.step()
    bench.arm = 1 << 1
    await bench.idle(8)
    assert not bench.granted_since(0), "withdrawn unarmed request granted"
    bench.arm = 0

    # intake cycle, select cycle
    for offset in (1, 2):
        got = await withdraw_case(bench, offset)
        assert got == [], f"withdraw at cycle {offset}: grants {got}"

    # select cycle, a younger request behind it
    got = await withdraw_case(bench, 2, other=3)
    assert got == [(5, 3, 2)], f"withdraw at cycle 2 with a request behind: grants {got}"

    # grant cycle, and the cycle the grant is seen
    for offset in (3, 4):
        got = await withdraw_case(bench, offset)
        assert got == [(4, 1, 2)], f"withdraw at cycle {offset}: grants {got}"

    # waiting in the list
    bench.up = bench.full & ~(1 << 2)
    bench.arm = 0b1010
    bench.request(1, 1 << 2)
    await bench.step()
    bench.request(3, 1 << 2)
    await bench.idle(10)
    bench.drop(1)
    await bench.step()
    bench.up = bench.full
    start = bench.cycle
    await bench.idle(10)
    got = [(g[0] - start, g[1], g[2]) for g in bench.granted_since(start)]
    assert got == [(3, 3, 2)], f"withdraw in the list: grants {got}"
    bench.arm = 0
    await bench.free_all()

    # withdraw and reload at once
    bench.arm = 1 << 1
    bench.request(1, 1 << 2)
    await bench.idle(2)
    bench.drop(1)
    await bench.step()
    start = bench.cycle
    bench.request(1, 1 << 3)
    await bench.idle(8)
    got = [(g[0] - start, g[1], g[2]) for g in bench.granted_since(start - 3)]
    assert got == [(4, 1, 3)], f"reload after withdraw: grants {got}"


@cocotb.test()
async def test_disable_invalid(dut):
    """A disable that empties a mask withdraws the request with invalid, unless the grant wins."""
    bench = Bench(dut, watchdog=800)
    await bench.start()
    full = bench.full

    # waiting request loses its only port
    bench.up = full & ~(1 << 2)
    bench.arm = 1 << 1
    bench.request(1, 1 << 2)
    await bench.idle(6)
    bench.enable = full & ~(1 << 2)
    start = bench.cycle
    await bench.step()
    assert bench.invalids[-1:] == [(start + 1, 1)], f"invalid {bench.invalids[-1:]}"
    bench.enable = full
    bench.up = full
    await bench.idle(8)
    assert not bench.granted_since(0), "grant after invalid"
    bench.arm = 0

    # one port of two disabled
    bench.up = full & ~0b1100
    bench.arm = 1 << 1
    bench.request(1, 0b1100)
    await bench.idle(5)
    bench.enable = full & ~(1 << 2)
    await bench.idle(3)
    bench.up = full
    count = len(bench.invalids)
    cycle, port = await bench.until_grant(1, 6)
    assert port == 3 and len(bench.invalids) == count
    bench.enable = full
    bench.arm = 0
    await bench.free_all()
    await bench.idle(2)

    # disable in the grant cycle, then in the select cycle
    for offset, expect_grant in ((3, True), (2, False)):
        bench.arm = 1 << 1
        count = len(bench.invalids)
        start = bench.cycle
        for k in range(8):
            if k == 0:
                bench.request(1, 1 << 2)
            bench.enable = full & ~(1 << 2) if k == offset else full
            await bench.step()
        got = bench.granted_since(start)
        if expect_grant:
            assert [(g[0] - start, g[2]) for g in got] == [(4, 2)] and len(bench.invalids) == count
        else:
            assert got == [] and bench.invalids[count:] == [(start + offset + 1, 1)], (
                f"disable at {offset}: grants {got}, invalid {bench.invalids[count:]}"
            )
        bench.arm = 0
        await bench.free_all()
        await bench.idle(2)

    # loaded but not armed
    bench.request(3, 1 << 1)
    await bench.idle(2)
    bench.enable = full & ~(1 << 1)
    start = bench.cycle
    await bench.step()
    bench.enable = full
    await bench.idle(2)
    assert bench.invalids[-1:] == [(start + 1, 3)], f"unarmed slot: invalid {bench.invalids[-1:]}"


@cocotb.test()
async def test_ownership(dut):
    """Free, owned and closing transitions, and ports that are busy or down are never granted."""
    bench = Bench(dut, watchdog=600)
    await bench.start()
    full = bench.full

    bench.arm = 1 << 1
    bench.request(1, 1 << 2)
    await bench.until_grant(1, 8)
    assert bench.seen.owned == 1 << 2 and bench.seen.owner[2] == 1
    bench.arm = 1 << 3
    bench.request(3, 1 << 2)
    await bench.idle(3)
    assert not bench.granted_since(bench.cycle - 2), "busy output granted"

    # close then release
    bench.close = 1 << 2
    await bench.step()
    assert bench.seen.closing == 1 << 2 and bench.seen.owned == 0
    await bench.idle(4)
    assert not bench.granted_since(bench.cycle - 4), "closing output granted"
    bench.release = 1 << 2
    start = bench.cycle
    await bench.step()
    assert bench.seen.closing == 0
    cycle, port = await bench.until_grant(3, 6)
    assert (cycle - start, port) == (3, 2), f"grant {cycle - start} cycles after release"

    # link drop keeps ownership
    bench.up = full & ~(1 << 2)
    await bench.idle(3)
    assert bench.seen.owned == 1 << 2 and bench.seen.owner[2] == 3
    bench.arm = 0
    bench.release = 1 << 2
    await bench.step()
    assert bench.seen.owned == 0

    # down port is not free
    bench.arm = 1 << 0
    bench.request(0, 1 << 2)
    await bench.idle(8)
    assert not bench.granted_since(bench.cycle - 8), "down output granted"
    bench.up = full
    start = bench.cycle
    cycle, port = await bench.until_grant(0, 6)
    assert (cycle - start, port) == (3, 2), f"grant {cycle - start} cycles after link up"

    # closing released by its own link loss path
    bench.close = 1 << 2
    await bench.step()
    bench.release = 1 << 2
    await bench.step()
    assert bench.seen.owned == 0 and bench.seen.closing == 0


@cocotb.test()
async def test_link_race(dut):
    """A link that falls in the select or grant cycle stops the grant, and its return is used a cycle later."""
    bench = Bench(dut, watchdog=400)
    await bench.start()
    full = bench.full
    port = 2

    # cycles, counted from the load, in which the link is down, and the cycle the grant shows
    cases = [((2, 3, 4), 8), ((3, 4, 5), 9), ((0, 1, 2, 3, 4), 8), ((1,), 5)]
    for down, expected in cases:
        bench.arm = 1 << 1
        start = bench.cycle
        got = []
        for k in range(12):
            if k == 0:
                bench.request(1, 1 << port)
            bench.up = full & ~(1 << port) if k in down else full
            for i in bits(bench.seen.grant):
                got.append((bench.cycle - start, bench.seen.port[i]))
                bench.release |= 1 << bench.seen.port[i]
            await bench.step()
        assert got == [(expected, port)], f"link down in cycles {down}: grants {got}, expected {[(expected, port)]}"
        bench.arm = 0
        await bench.idle(2)


@cocotb.test()
async def test_grant_rotation(dut):
    """Each grant searches the candidates cyclically from the port after the last one granted."""
    bench = Bench(dut, watchdog=600)
    await bench.start()
    n = bench.n
    group = 0b1110

    def following(last, candidates):
        for offset in range(1, n + 1):
            port = (last + offset) % n
            if candidates >> port & 1:
                return port
        raise AssertionError("no candidate")

    async def grant(i, mask, release=True):
        bench.arm |= 1 << i
        bench.request(i, mask)
        _, port = await bench.until_grant(i, 8)
        bench.arm &= ~(1 << i)
        if release:
            bench.release = 1 << port
        await bench.step()
        return port

    # The first grant after reset may take any candidate, and later ones follow it.
    last = await grant(1, group)
    assert group >> last & 1
    for k in range(6):
        port = await grant(2 + k % 2, group)
        assert port == following(last, group), f"grant {port} after {last}"
        last = port

    # a single-port grant moves the pointer too
    last = await grant(1, 1 << 2)
    port = await grant(3, group)
    assert port == following(2, group), f"grant {port} after a grant of port 2"
    last = port

    # a busy port is skipped
    busy = following(last, group)
    held = await grant(1, 1 << busy, release=False)
    port = await grant(2, group)
    assert port == following(held, group & ~(1 << busy)), f"grant {port} with port {busy} busy"
    bench.release = 1 << busy
    await bench.step()


@cocotb.test()
async def test_priority_order(dut):
    """High before low, oldest first within a priority, and the age rule across masks."""
    bench = Bench(dut, watchdog=800)
    await bench.start()
    full = bench.full
    port = 2

    async def drain(order_expected):
        bench.up = full
        got = []
        for _ in range(60):
            for i in bits(bench.seen.grant):
                got.append(i)
                bench.arm &= ~(1 << i)
                bench.release |= 1 << bench.seen.port[i]
            if len(got) == len(order_expected):
                break
            await bench.step()
        assert got == order_expected, f"grant order {got}, expected {order_expected}"
        await bench.step()

    # mixed priorities on one port
    bench.up = full & ~(1 << port)
    bench.arm = 0b1111
    for i, high in ((0, False), (1, True), (2, False), (3, True)):
        bench.request(i, 1 << port, high)
        await bench.step()
    await bench.idle(3)
    await drain([1, 3, 0, 2])

    # equal priority keeps entry order
    bench.up = full & ~(1 << port)
    bench.arm = 0b1111
    for i in (3, 0, 2, 1):
        bench.request(i, 1 << port)
        await bench.step()
    await bench.idle(3)
    await drain([3, 0, 2, 1])

    # older request listing the only free port takes it
    bench.up = full & ~0b0110
    bench.arm = 0b0011
    bench.request(0, 0b0110)
    await bench.step()
    bench.request(1, 0b0100)
    await bench.idle(4)
    bench.up = full & ~0b0010
    cycle, got = await bench.until_grant(0, 6)
    assert got == 2 and not bench.granted_since(cycle, 1), "younger request took the port"
    bench.up = full
    await bench.idle(3)
    bench.release = 1 << 2
    cycle, got = await bench.until_grant(1, 8)
    assert got == 2
    bench.arm = 0
    await bench.free_all()


async def hog(bench, port, highs, low, cycles, hold=2, low_first=True):
    """High inputs keep asking for one port while a low request waits; returns the high grants before it."""
    bench.up = bench.full & ~(1 << port)
    order = [low] + list(highs) if low_first else list(highs) + [low]
    for i in order:
        bench.arm |= 1 << i
        bench.request(i, 1 << port, i != low)
        await bench.step()
    await bench.idle(3)
    bench.up = bench.full
    before = 0
    release_at = None
    for _ in range(cycles):
        for i in bits(bench.seen.grant):
            if i == low:
                bench.release |= 1 << port
                for h in highs:
                    if bench.slot_loaded[h]:
                        bench.drop(h)
                bench.arm = 0
                await bench.idle(4)
                await bench.free_all()
                await bench.idle(2)
                return before
            before += 1
            release_at = bench.cycle + hold
        if release_at is not None and bench.cycle >= release_at:
            bench.release |= 1 << port
            bench.request(bench.seen.owner[port], 1 << port, True)
            release_at = None
        await bench.step()
    raise AssertionError(f"low request not granted in {cycles} cycles, {before} high grants")


@cocotb.test()
async def test_aging(dut):
    """Waiting low requests are promoted after the aging limit of high grants and keep their age."""
    bench = Bench(dut, watchdog=1500)
    await bench.start()
    n = bench.n
    highs = [i for i in range(1, n) if i != 2][:3]

    # oldest low waits for exactly the limit
    before = await hog(bench, 2, highs, 0, 200)
    assert before == AGING_LIMIT, f"{before} high grants before the low request"

    # low request younger than the highs: they pass it, then the limit counts
    before = await hog(bench, 2, highs, 0, 200, low_first=False)
    assert len(highs) <= before <= len(highs) + AGING_LIMIT, f"{before} high grants before the low request"

    # high grants with no low waiting do not count
    bench.arm = 0
    start = bench.cycle
    for _ in range(3):
        bench.arm |= 1 << highs[0]
        bench.request(highs[0], 1 << 1, True)
        await bench.until_grant(highs[0], 8)
        bench.arm = 0
        bench.release = 1 << 1
        await bench.idle(2)
    before = await hog(bench, 2, highs, 0, 200)
    assert before == AGING_LIMIT, f"{before} high grants before the low request after idle highs"
    assert len(bench.granted_since(start)) >= 3 + AGING_LIMIT + 1
    readings = {state.late_promotion for state in bench.model.states}
    dut._log.info("promotion edge readings still open: %s", readings)


@cocotb.test()
async def test_random_contention(dut):
    """Overlapping groups, mixed priorities, timeouts and closes, fixed seeds."""
    bench = Bench(dut, watchdog=scaled(40000) + 100)
    await bench.start()
    for seed in (SEED_BASE * 101 + 1, SEED_BASE * 101 + 2):
        traffic = Traffic(bench, random.Random(seed), load=0.3, high=0.3, withdraw=0.01, abandon=0.01,
                          hold=(0, 10))
        stats = await traffic.run(scaled(8000))
        dut._log.info("seed %d: %s, peak model states %d", seed, stats, bench.peak_states)
        assert stats["grants"] > 500 and stats["withdraws"] > 10 and stats["closes"] > 10, stats
        await bench.reset()


@cocotb.test()
async def test_random_links(dut):
    """Link drops and returns, port disables and enables under load, fixed seeds."""
    bench = Bench(dut, watchdog=scaled(40000) + 100)
    await bench.start()
    for seed in (SEED_BASE * 103 + 1, SEED_BASE * 103 + 2):
        traffic = Traffic(bench, random.Random(seed), load=0.3, high=0.25, withdraw=0.005, abandon=0.01,
                          hold=(0, 16), link=0.01, enable=0.004, race=0.05)
        stats = await traffic.run(scaled(8000))
        dut._log.info("seed %d: %s, peak model states %d", seed, stats, bench.peak_states)
        assert stats["grants"] > 300 and stats["invalids"] > 5 and stats["link_falls"] > 20, stats
        await bench.reset()


@cocotb.test()
async def test_random_saturated(dut):
    """Every input keeps asking for a few ports, long holds, so the list stays full."""
    bench = Bench(dut, watchdog=scaled(30000) + 100)
    await bench.start()
    for seed in (SEED_BASE * 107 + 1,):
        traffic = Traffic(bench, random.Random(seed), load=0.8, high=0.4, withdraw=0.003, abandon=0.005,
                          hold=(2, 30), link=0.002, race=0.02)
        stats = await traffic.run(scaled(12000))
        dut._log.info("seed %d: %s, peak model states %d", seed, stats, bench.peak_states)
        assert stats["grants"] > 300, stats


@cocotb.test()
async def test_grant_bound_fair(dut):
    """With owners releasing within the hold limit and a live port in every mask, waits stay in the bound."""
    bench = Bench(dut, watchdog=scaled(30000) + 100)
    await bench.start()
    for seed in (SEED_BASE * 109 + 1, SEED_BASE * 109 + 2):
        traffic = Traffic(bench, random.Random(seed), load=0.7, high=0.5, withdraw=0.002, abandon=0.01,
                          hold=(0, HOLD_LIMIT - 1), race=0.0, fair=True)
        stats = await traffic.run(scaled(10000))
        bound = grant_bound(bench.n)
        dut._log.info("seed %d: %s, bound %d", seed, stats, bound)
        assert stats["grants"] > 1000 and stats["longest_wait"] <= bound, stats
        await bench.reset()
    if hasattr(dut, "bound_checks"):
        assert int(dut.bound_checks.value) > 0, "grant bound assertion never active"


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset under traffic clears every slot and owner, and a load right after reset is served."""
    bench = Bench(dut, watchdog=scaled(8000) + 200)
    await bench.start()
    rng = random.Random(SEED_BASE * 113)
    for _ in range(3):
        traffic = Traffic(bench, rng, load=0.5, high=0.3, hold=(2, 20), link=0.005)
        await traffic.run(scaled(1500))
        assert bench.seen.owned or bench.seen.closing or bench.model.states[0].order, "nothing in flight"
        await bench.reset()
        bench.arm = 1 << 1
        bench.request(1, 1 << 3)
        start = bench.cycle
        await bench.step()
        cycle, port = await bench.until_grant(1, 8)
        assert (cycle - start, port) == (4, 3), f"first load after reset: grant {port} after {cycle - start}"
        bench.arm = 0
        await bench.free_all()


@cocotb.test()
async def test_parity_upsets(dut):
    """Upsets of every parity-protected register under load are reported, lose nothing and break no rule."""
    bench = Bench(dut, watchdog=scaled(12000) + 600)
    await bench.start()
    n = bench.n
    rng = random.Random(SEED_BASE * 127)
    select = "u_allocator.u_list.u_select"
    select_width = len(bench.handle(f"{select}.value_q"))
    assert select_width == 1 + bench.width, f"select parity register holds {select_width} bits"
    kinds = ["select", "select parity", "link", "link parity", "mask", "mask parity"]
    injected = dict.fromkeys(kinds, 0)
    traffic = Traffic(bench, rng, load=0.5, high=0.3, withdraw=0.0, abandon=0.01, hold=(0, 10),
                      race=0.0)

    async def upset(kind):
        if kind.startswith("select"):
            if kind == "select":
                flagged = await bench.flip(f"{select}.value_q", rng.randrange(select_width))
            else:
                flagged = await bench.flip(f"{select}.gen_parity.parity_q", 0)
            bench.upsets["select_upset"] = True
        elif kind.startswith("link"):
            if kind == "link":
                flagged = await bench.flip("u_allocator.u_link.value_q", rng.randrange(n))
            else:
                flagged = await bench.flip("u_allocator.u_link.gen_parity.parity_q", 0)
            bench.upsets["link_upset"] = True
        else:
            # Only a slot holding a request is checked, so the flip goes to one.
            valid = bench.model.agreed("valid")
            if not valid:
                return False
            i = rng.choice(list(bits(valid)))
            if kind == "mask":
                flagged = await bench.flip("u_allocator.slot_mask_q", i * n + rng.randrange(n))
            else:
                flagged = await bench.flip("u_allocator.slot_parity_q", i)
            bench.upsets["mask_upset"] = 1 << i
        assert flagged == 1, f"cycle {bench.cycle}: {kind} upset not reported on parity_err_o"
        return True

    # UNDER LOAD
    for cycle in range(scaled(6000)):
        traffic.plan()
        if cycle % 5 == 2:
            kind = kinds[cycle // 5 % len(kinds)]
            injected[kind] += await upset(kind)
        await bench.step()
    stats = traffic.stats
    dut._log.info("upsets %s, traffic %s, peak model states %d", injected, stats, bench.peak_states)
    assert min(injected.values()) >= 20, f"too few upsets of some register: {injected}"
    assert stats["retries"] >= 20 and stats["grants"] > 500, stats

    # DRAIN
    # Every request loaded, including those refused with retry and issued again, ends in a grant.
    traffic.rates["load"] = 0.0
    for _ in range(500):
        if not any(agent.loaded for agent in traffic.agents) and not any(traffic.reissue):
            break
        traffic.plan()
        await bench.step()
    assert not any(agent.loaded for agent in traffic.agents), "requests still waiting after the drain"
    assert not any(traffic.reissue), "refused requests not issued again"
    assert stats["invalids"] == stats["retries"], f"refusals other than retry: {stats}"
    assert stats["grants"] == stats["loads"], f"{stats['loads']} requests loaded, {stats['grants']} granted"
