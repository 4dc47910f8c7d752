from collections import deque
from dataclasses import dataclass

# CHARACTERS
EOP = 0x100
EEP = 0x101
FLAG = 0x100

# SIZES
NETS = (0, 1)
NET_NAMES = "AB"
TAG_CHARS = 4
LOGICAL_FIRST = 32
LOGICAL_LAST = 254
COUNT_MAX = 0xFFFF
SEQ_MODULO = 1 << 16

# REGISTER OFFSETS
ID = 0x000
CTRL = 0x004
NODE_ADDR = 0x008
TIMEOUT_PRESCALE = 0x00C
TIMEOUT_LIMIT = 0x010
AGE_PERIOD = 0x014
STATUS = 0x018
BUILD = 0x01C
IRQ_STATUS = 0x020
IRQ_ENABLE = 0x024
SENT_A = 0x040
SENT_B = 0x044
ABANDONED_A = 0x048
ABANDONED_B = 0x04C
TX_DISCARDED = 0x050
BAD_A = 0x054
BAD_B = 0x058
CUT_A = 0x05C
CUT_B = 0x060
TWINS = 0x064
DELIVERED = 0x068
EVICTIONS = 0x06C
EXPIRIES = 0x070
PARITY_ERRORS = 0x074
DISAGREE_0 = 0x078
DISAGREE_1 = 0x07C
DISAGREE_2 = 0x080

ID_VALUE = 0x5744_4E01

SENT = (SENT_A, SENT_B)
ABANDONED = (ABANDONED_A, ABANDONED_B)
BAD = (BAD_A, BAD_B)
CUT = (CUT_A, CUT_B)

# INTERRUPT BITS
IRQ_DISAGREE = 0
IRQ_PARITY = 1
IRQ_ABANDONED = 2
IRQ_TX_DISCARDED = 3
IRQ_BAD = 4
IRQ_CUT = 5
IRQ_EVICTED = 6
IRQ_MASK = 0x7F

# REGISTER KINDS
RO, RW, W1C, WC = "RO", "RW", "W1C", "WC"

COUNTERS = (SENT_A, SENT_B, ABANDONED_A, ABANDONED_B, TX_DISCARDED, BAD_A, BAD_B, CUT_A, CUT_B, TWINS,
            DELIVERED, EVICTIONS, EXPIRIES, PARITY_ERRORS, DISAGREE_0, DISAGREE_1, DISAGREE_2)

# Counter events that also raise an interrupt bit
COUNTER_IRQ = {
    ABANDONED_A: IRQ_ABANDONED, ABANDONED_B: IRQ_ABANDONED, TX_DISCARDED: IRQ_TX_DISCARDED,
    BAD_A: IRQ_BAD, BAD_B: IRQ_BAD, CUT_A: IRQ_CUT, CUT_B: IRQ_CUT, EVICTIONS: IRQ_EVICTED,
    PARITY_ERRORS: IRQ_PARITY, DISAGREE_0: IRQ_DISAGREE, DISAGREE_1: IRQ_DISAGREE, DISAGREE_2: IRQ_DISAGREE,
}

REGISTER_NAMES = {
    ID: "ID", CTRL: "CTRL", NODE_ADDR: "NODE_ADDR", TIMEOUT_PRESCALE: "TIMEOUT_PRESCALE",
    TIMEOUT_LIMIT: "TIMEOUT_LIMIT", AGE_PERIOD: "AGE_PERIOD", STATUS: "STATUS", BUILD: "BUILD",
    IRQ_STATUS: "IRQ_STATUS", IRQ_ENABLE: "IRQ_ENABLE", SENT_A: "SENT_A", SENT_B: "SENT_B",
    ABANDONED_A: "ABANDONED_A", ABANDONED_B: "ABANDONED_B", TX_DISCARDED: "TX_DISCARDED", BAD_A: "BAD_A",
    BAD_B: "BAD_B", CUT_A: "CUT_A", CUT_B: "CUT_B", TWINS: "TWINS", DELIVERED: "DELIVERED",
    EVICTIONS: "EVICTIONS", EXPIRIES: "EXPIRIES", PARITY_ERRORS: "PARITY_ERRORS", DISAGREE_0: "DISAGREE_0",
    DISAGREE_1: "DISAGREE_1", DISAGREE_2: "DISAGREE_2",
}
REGISTER_BY_NAME = {name: addr for addr, name in REGISTER_NAMES.items()}


@dataclass(frozen=True)
class DnConfig:
    tmr: bool = True
    buf_chars: int = 1024
    commit_depth: int = 4
    filter_entries: int = 32
    age_tick_cycles: int = 1024
    age_max: int = 255
    prescale_reset: int = 4000
    timeout_reset: int = 8
    node_addr_reset: int = 32

    @property
    def quiet_cycles(self):
        return 3 * self.age_max * self.age_tick_cycles


# The testbench harness builds the interface with this configuration.
TEST_CONFIG = DnConfig(age_tick_cycles=16, age_max=16)

# A verdict this close to an aging step is counted as one near it
NEAR_STEP = 4


def is_end(char):
    return char >= FLAG


def normalize(char):
    """End markers by bit 0 only, as the receiving side reads them."""
    return (EEP if char & 1 else EOP) if is_end(char) else char


def format_chars(chars, limit=12):
    names = ["EOP" if c == EOP else "EEP" if c == EEP else f"{c:#05x}" if is_end(c) else f"{c:02x}"
             for c in chars[:limit]]
    more = f" ... ({len(chars)} chars)" if len(chars) > limit else ""
    return "[" + " ".join(names) + more + "]"


def is_header(char):
    return LOGICAL_FIRST <= char <= LOGICAL_LAST


def tag_chars(dest, source, sequence):
    return [dest, source, sequence >> 8 & 0xFF, sequence & 0xFF]


def copy_tag(chars):
    """(source, sequence number) of a received copy, or None when it is shorter than its tag."""
    if len(chars) < TAG_CHARS or any(is_end(c) for c in chars[:TAG_CHARS]):
        return None
    return chars[1], chars[2] << 8 | chars[3]


# TRANSMIT SIDE

@dataclass
class HostPacket:
    chars: list
    valid: bool
    sequence: int = None
    nets: tuple = ()

    @property
    def dest(self):
        return self.chars[0]

    @property
    def end(self):
        return normalize(self.chars[-1])

    def copy(self, source):
        """Characters of a whole copy on a network."""
        return [*tag_chars(self.dest, source, self.sequence), *self.chars[1:-1], self.end]


# TWIN FILTER

@dataclass
class FilterEntry:
    source: int
    sequence: int
    aged: bool = False
    written: int = None  # cycle of the verdict that wrote it
    parity_ok: bool = True


class TwinFilter:
    def __init__(self, entries):
        self.slots = [None] * entries
        self.pointer = 0

    def reset(self):
        self.slots = [None] * len(self.slots)
        self.pointer = 0

    @property
    def used(self):
        return sum(slot is not None for slot in self.slots)

    def holds(self, tag):
        return self.find(tag) is not None

    def find(self, tag):
        return next((slot for slot in self.slots if slot is not None and (slot.source, slot.sequence) == tag), None)

    def check(self, tag):
        """Verdict on one tag: ("twin" | "commit", evicted, a parity check failed)."""
        hits = [index for index, slot in enumerate(self.slots)
                if slot is not None and (slot.source, slot.sequence) == tag]
        good = [index for index in hits if self.slots[index].parity_ok]
        failed = [index for index in hits if not self.slots[index].parity_ok]

        # a good hit wins over one whose parity fails, and both are freed
        if good:
            for index in good[:1] + failed:
                self.slots[index] = None
            return "twin", False, bool(failed)

        # a hit whose parity fails commits the copy and writes its tag there, the pointer staying
        if failed:
            self.slots[failed[0]] = FilterEntry(*tag)
            return "commit", False, True

        # The entries form a ring: a miss always takes the entry at the pointer.
        evicted = self.slots[self.pointer] is not None
        self.slots[self.pointer] = FilterEntry(*tag)
        self.pointer = (self.pointer + 1) % len(self.slots)
        return "commit", evicted, False

    def upset(self, index, tag):
        """One upset turns the tag of valid entry `index` into `tag`, and its parity then fails."""
        slot = self.slots[index]
        if slot is None:
            raise ValueError(f"entry {index} is free")
        slot.source, slot.sequence = tag
        slot.parity_ok = False

    def index(self, tag):
        places = [index for index, slot in enumerate(self.slots)
                  if slot is not None and (slot.source, slot.sequence) == tag]
        return places[0] if len(places) == 1 else None

    def age_step(self, now=None):
        """Free the aged entries and age the others, except an entry a verdict wrote in cycle `now`.
        Returns the entries freed."""
        freed = []
        for index, slot in enumerate(self.slots):
            if slot is None or (now is not None and slot.written == now):
                continue
            if slot.aged:
                self.slots[index] = None
                freed.append(slot)
            else:
                slot.aged = True
        return freed


# RECEIVE SIDE

@dataclass
class Copy:
    net: int
    chars: list          # characters taken, the end marker included when there was one
    cut: bool = False    # ended by a link loss
    node_addr: int = None
    cycle: int = None    # cycle of the end marker's transfer, or of the loss
    outcome: str = None  # "cut", "bad", "twin" or "commit"
    judged: int = None   # cycle of the filter's verdict
    reason: str = None

    @property
    def data(self):
        return [c for c in self.chars if not is_end(c)]

    @property
    def tag(self):
        return copy_tag(self.data)


@dataclass
class Check:
    copy: Copy
    asked: int           # cycle in which the receiver asks
    granted: int = None


class Delivery:
    """A committed copy on its way to the host."""

    __slots__ = ("net", "chars", "tag", "commit_cycle")

    def __init__(self, net, chars, tag, commit_cycle):
        self.net = net
        self.chars = chars  # what the host must see, EOP included
        self.tag = tag
        self.commit_cycle = commit_cycle

    def __repr__(self):
        return f"Delivery({NET_NAMES[self.net]} {format_chars(self.chars)})"


class DnModel:
    """Transaction-level model of the dual-network interface.

    The testbench reports what crossed the pins (host packets as the transmitter took them,
    copies as the receivers took them) and advances the model cycle by cycle. The model
    answers with the copies to expect on the networks, the verdict on each received copy in
    the cycle the filter gives it, the packets due at the host and the register file. Its
    cycles are the testbench's, from the cycle in which the reset was released.
    """

    def __init__(self, config=TEST_CONFIG):
        self.config = config
        self.filter = TwinFilter(config.filter_entries)
        self.released = 0
        self.reset()

    # RESET

    def reset(self):
        c = self.config
        self.regs = {
            CTRL: 0x3, NODE_ADDR: c.node_addr_reset, TIMEOUT_PRESCALE: c.prescale_reset,
            TIMEOUT_LIMIT: c.timeout_reset, AGE_PERIOD: c.age_max, IRQ_STATUS: 0, IRQ_ENABLE: 0,
        }
        self.regs.update({addr: 0 for addr in COUNTERS})
        self.sequence = 0
        self.filter.reset()
        self.pending = {net: deque() for net in NETS}  # committed, not yet delivered
        self.checks = []           # asked and not yet judged, in the order asked
        self.last_served = None
        self.last_merged = None
        self.link_up = [True, True]
        self.out_of_service = [False, False]
        self.quiet = True
        self.age_ticks = 0
        self.age_count = 0
        self.age_period = c.age_max
        self.age_steps = 0
        self.step_due = None       # cycle of the aging step after the tick that completed a period
        self.last_step = None
        self.expired = 0
        self.now = self.released   # last cycle advanced through
        self.near_step = 0         # verdicts within NEAR_STEP cycles of an aging step
        self.turned = 0            # of those, verdicts that the step on its other side would change
        self.freed_at = {}         # tag: cycle of the aging step that freed it

    def release(self, cycle):
        """rst_ni rose in `cycle`, whose rising edge is the first the interface runs on."""
        self.released = cycle
        self.now = cycle

    # REGISTER FILE

    def reg_read(self, addr):
        addr &= 0xFFC
        if addr == ID:
            return ID_VALUE, False
        if addr == STATUS:
            value = sum(int(up) << net for net, up in enumerate(self.link_up))
            value |= sum(int(oos) << (2 + net) for net, oos in enumerate(self.out_of_service))
            return value | int(self.quiet) << 4, False
        if addr == BUILD:
            return (int(self.config.tmr) | (self.config.age_max & 0xFF) << 8
                    | (self.config.age_tick_cycles & 0xFFFF) << 16), False
        if addr in self.regs:
            return self.regs[addr], False
        return 0, True

    def reg_write(self, addr, data, strb=0xF):
        if not 0 <= data <= 0xFFFF_FFFF or not 0 <= strb <= 0xF:
            raise ValueError(f"write {data:#x} with strobe {strb:#x}")
        addr &= 0xFFC
        if addr in (ID, STATUS, BUILD):
            return False
        if addr not in self.regs:
            return True
        lanes = sum(0xFF << 8 * lane for lane in range(4) if strb >> lane & 1)
        old = self.regs[addr]
        if addr in COUNTERS:
            if strb:
                self.regs[addr] = 0
        elif addr == IRQ_STATUS:
            self.regs[addr] = old & ~(data & lanes) & IRQ_MASK
        elif addr == AGE_PERIOD:
            if strb & 1:
                self.regs[addr] = min(max(data & 0xFF, 1), self.config.age_max)
        else:
            mask = {CTRL: 0x3, NODE_ADDR: 0xFF, TIMEOUT_PRESCALE: 0xFFFF, TIMEOUT_LIMIT: 0xFF,
                    IRQ_ENABLE: IRQ_MASK}[addr]
            self.regs[addr] = ((old & ~lanes) | (data & lanes)) & mask
        return False

    def reg(self, name):
        return self.reg_read(REGISTER_BY_NAME[name])[0]

    def count(self, addr, amount=1):
        if amount:
            self.regs[addr] = min(self.regs[addr] + amount, COUNT_MAX)
            if addr in COUNTER_IRQ:
                self.regs[IRQ_STATUS] |= 1 << COUNTER_IRQ[addr]

    @property
    def irq(self):
        return bool(self.regs[IRQ_STATUS] & self.regs[IRQ_ENABLE])

    @property
    def node_addr(self):
        return self.regs[NODE_ADDR]

    def enabled(self, net):
        return bool(self.regs[CTRL] >> net & 1)

    def qualifies(self, net):
        return self.enabled(net) and self.link_up[net] and not self.out_of_service[net]

    # TRANSMIT

    def host_packet(self, chars):
        """Judge a host packet as taken from the host, end marker last."""
        if not chars or not is_end(chars[-1]) or any(is_end(c) for c in chars[:-1]):
            raise ValueError(f"not one packet: {format_chars(chars)}")
        valid = len(chars) > 1 and is_header(chars[0])
        packet = HostPacket(list(chars), valid)
        if not valid:
            self.count(TX_DISCARDED)
        return packet

    def choose(self, packet, nets=None):
        """Copy choice: the packet goes on `nets`, by default every network that qualifies."""
        if nets is None:
            nets = tuple(net for net in NETS if self.qualifies(net))
        if not packet.valid or not nets:
            raise ValueError("no copy to choose")
        packet.nets = tuple(nets)
        packet.sequence = self.sequence
        self.sequence = (self.sequence + 1) % SEQ_MODULO
        for net in nets:
            self.count(SENT[net])
        return {net: packet.copy(self.node_addr) for net in nets}

    def drop_waiting(self, packet):
        """The header waited for a network until the timeout."""
        self.count(TX_DISCARDED)

    def abandon(self, net):
        self.count(ABANDONED[net])
        self.out_of_service[net] = True

    def abandon_done(self, net):
        self.out_of_service[net] = False

    def skip_sequence(self, count):
        self.sequence = (self.sequence + count) % SEQ_MODULO

    # RECEIVE

    def classify(self, copy):
        """First stage of a copy's judgement, from its ending and its tag."""
        data = copy.data
        if copy.cut or (copy.chars and normalize(copy.chars[-1]) == EEP):
            return "cut", "EEP" if not copy.cut else "link loss"
        if len(data) < TAG_CHARS:
            return "bad", "short"
        node = self.node_addr if copy.node_addr is None else copy.node_addr
        if data[0] != node:
            return "bad", "destination"
        if not is_header(data[1]):
            return "bad", "source"
        if len(data) > self.config.buf_chars:
            return "bad", "too long"
        return "check", None

    def receive(self, copy):
        """A copy ended. Cut and bad copies are counted here, good ones return "check"."""
        if copy.cut and not copy.chars:
            copy.outcome = "none"
            return copy.outcome
        kind, copy.reason = self.classify(copy)
        if kind == "cut":
            self.count(CUT[copy.net])
        elif kind == "bad":
            self.count(BAD[copy.net])
        copy.outcome = kind
        return kind

    # TWIN CHECKS

    def ask(self, copy):
        """A good copy's EOP was taken in `copy.cycle`, so its receiver asks in the cycle after."""
        self.checks.append(Check(copy, copy.cycle + 1))

    def advance(self, cycle):
        """Run the filter up to and including `cycle`. Returns the copies judged and the aging steps
        taken, as (cycle, entries freed)."""
        judged, steps = [], []
        while self.now < cycle:
            self.now += 1
            self._cycle(self.now, judged, steps)
        return judged, steps

    def _cycle(self, now, judged, steps):
        # verdict on the check granted in the cycle before
        granted = next((check for check in self.checks if check.granted is not None), None)
        if granted is not None:
            self.checks.remove(granted)
            self._verdict(granted.copy, now)
            judged.append(granted.copy)

        # an aging step acts after the verdict of its cycle
        if self.step_due == now:
            steps.append((now, self._age_step(now)))

        # grant, round robin when both receivers ask
        asking = [check for check in self.checks if check.asked <= now]
        if asking:
            first = 1 if self.last_served == 0 else 0
            check = min(asking, key=lambda check: check.copy.net != first)
            check.granted = now
            self.last_served = check.copy.net

        # Ticks count the cycle in which rst_ni rose as the first, so the first tick is in the
        # AgeTickCycles-th cycle. The quiet time then ends so that the host's first character is
        # taken 3 x AgeMax x AgeTickCycles cycles after the release.
        if (now - self.released + 1) % self.config.age_tick_cycles == 0:
            self._age_tick(now)

    def _verdict(self, copy, now):
        tag = copy.tag
        entry = self.filter.find(tag)
        step = self.next_step()
        if (self.last_step is not None and now - self.last_step <= NEAR_STEP) or step - now <= NEAR_STEP:
            self.near_step += 1
            if (entry is not None and entry.aged and step - now <= NEAR_STEP) or \
                    (entry is None and now - self.freed_at.get(tag, -NEAR_STEP - 1) <= NEAR_STEP):
                self.turned += 1

        verdict, evicted, parity_failed = self.filter.check(tag)
        copy.outcome = verdict
        copy.judged = now
        if evicted:
            self.count(EVICTIONS)
        if parity_failed:
            self.count(PARITY_ERRORS)
        if verdict == "twin":
            self.count(TWINS)
        else:
            self.filter.find(tag).written = now
            self.pending[copy.net].append(Delivery(copy.net, [*copy.data, EOP], tag, now))

    def _age_tick(self, now):
        self.age_ticks += 1
        if self.age_ticks >= 3 * self.config.age_max:
            self.quiet = False
        self.age_count += 1
        if self.age_count == self.age_period:
            self.step_due = now + 1

    def _age_step(self, now):
        self.step_due = None
        self.age_count = 0
        self.age_period = self.regs[AGE_PERIOD]
        self.age_steps += 1
        self.last_step = now
        freed = self.filter.age_step(now)
        for slot in freed:
            self.freed_at[(slot.source, slot.sequence)] = now
        self.freed_at = {tag: when for tag, when in self.freed_at.items() if now - when <= NEAR_STEP}
        self.expired += len(freed)
        self.count(EXPIRIES, len(freed))
        return len(freed)

    def next_step(self):
        """Cycle of the next aging step after the cycle last advanced through."""
        if self.step_due is not None:
            return self.step_due
        ticks = self.config.age_tick_cycles
        phase = (self.now - self.released + 1) % ticks
        tick = self.now + (ticks - phase if phase else ticks)
        return tick + (self.age_period - self.age_count - 1) * ticks + 1

    @property
    def busy(self):
        return bool(self.checks)

    # HOST RECEIVE

    def deliver(self, chars):
        """A packet taken by the host. Returns the network it came from, raises on a mismatch."""
        chars = list(chars)
        matches = [net for net in NETS if self.pending[net] and self.pending[net][0].chars == chars]
        if not matches:
            want = {NET_NAMES[net]: self.pending[net][0] for net in NETS if self.pending[net]}
            raise AssertionError(f"host received {format_chars(chars)}, waiting: {want or 'nothing'}")
        net = min(matches, key=lambda net: self.pending[net][0].commit_cycle)
        self.pending[net].popleft()
        self.last_merged = net
        self.count(DELIVERED)
        return net

    def waiting(self):
        return [delivery for net in NETS for delivery in self.pending[net]]
