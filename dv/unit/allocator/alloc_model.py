from dataclasses import dataclass
from itertools import product

FREE = 0
OWNED = 1
CLOSING = 2

# The model keeps every state the specification allows. Choices it leaves free are
# branched on and pruned by what the design shows at its ports:
# - which armed slot the intake admits when several wait (any order within the
#   round-robin bound of NumPorts - 1 cycles passed over),
# - the rotation pointer before the first grant after reset,
# - whether aging promotes at the edge where the count reaches the limit or one cycle later,
# - whether a slot withdrawn in the cycle its mask empties or its mask parity fails also pulses
#   invalid or retry,
# - whether the intake spends its turn on a slot removed in that cycle.
MAX_STATES = 20000


class ModelError(AssertionError):
    pass


class StimulusError(AssertionError):
    pass


def bits(value):
    index = 0
    while value:
        if value & 1:
            yield index
        value >>= 1
        index += 1


def first_from(vector, start, n):
    for offset in range(n):
        port = (start + offset) % n
        if vector >> port & 1:
            return port
    return None


@dataclass(frozen=True)
class Inputs:
    load: int
    mask: tuple
    high: int
    arm: int
    withdraw: int
    enable: int
    up: int
    release: int
    close: int
    # Upsets of parity-protected registers in this cycle, injected by the testbench
    select_upset: bool = False  # select registers
    link_upset: bool = False  # sampled link state
    mask_upset: int = 0  # slots whose mask or mask parity bit was flipped


@dataclass(frozen=True)
class Seen:
    grant: int
    port: tuple
    invalid: int
    retry: int
    owned: int
    closing: int
    owner: tuple
    tmr_err: int


@dataclass(frozen=True)
class State:
    valid: int
    mask: tuple
    high: int
    order: tuple
    select: tuple | None
    own: tuple
    owner: tuple
    last: int | None
    count: int
    intake_wait: tuple
    rsp_grant: tuple | None
    rsp_invalid: int
    rsp_retry: int
    late_promotion: bool | None  # None until the two readings of the promotion edge differ
    up_sampled: int  # link state as the select stage sees it, one cycle old


@dataclass
class Grant:
    cycle: int
    input: int
    port: int
    high: bool
    listed_before: tuple
    candidate: int


class AllocatorModel:
    def __init__(self, num_ports, aging_limit=4):
        self.n = num_ports
        self.full = (1 << num_ports) - 1
        self.aging_limit = aging_limit
        self.cycle = 0
        self.states = []
        self.reset()

    # RESET
    def reset(self):
        n = self.n
        base = State(
            valid=0,
            mask=(0,) * n,
            high=0,
            order=(),
            select=None,
            own=(FREE,) * n,
            owner=(None,) * n,
            last=None,
            count=0,
            intake_wait=(0,) * n,
            rsp_grant=None,
            rsp_invalid=0,
            rsp_retry=0,
            late_promotion=None,
            up_sampled=0,
        )
        self.states = [base]
        self.cycle = 0

    # PREDICTED OUTPUTS
    def expected(self, state):
        n = self.n
        grant = 0
        port = [None] * n
        if state.rsp_grant is not None:
            grant = 1 << state.rsp_grant[0]
            port[state.rsp_grant[0]] = state.rsp_grant[1]
        owned = sum(1 << p for p in range(n) if state.own[p] == OWNED)
        closing = sum(1 << p for p in range(n) if state.own[p] == CLOSING)
        owner = tuple(state.owner[p] if state.own[p] == OWNED else None for p in range(n))
        return Seen(grant, tuple(port), state.rsp_invalid, state.rsp_retry, owned, closing, owner, 0)

    @staticmethod
    def matches(expected, seen):
        if (expected.grant, expected.invalid, expected.retry) != (seen.grant, seen.invalid, seen.retry):
            return False
        if (expected.owned, expected.closing, expected.tmr_err) != (seen.owned, seen.closing, seen.tmr_err):
            return False
        for i in bits(expected.grant):
            if expected.port[i] != seen.port[i]:
                return False
        for p in bits(expected.owned):
            if expected.owner[p] != seen.owner[p]:
                return False
        return True

    # COMPARE AND PRUNE
    def check(self, seen):
        kept = [s for s in self.states if self.matches(self.expected(s), seen)]
        if not kept:
            expected = sorted({self.describe(self.expected(s)) for s in self.states})
            raise ModelError(
                f"cycle {self.cycle}: design shows {self.describe(seen)}, "
                f"model allows {' | '.join(expected[:4])}"
                + (f" (+{len(expected) - 4} more)" if len(expected) > 4 else "")
            )
        self.states = kept

    def describe(self, seen):
        grants = [f"{i}->{seen.port[i]}" for i in bits(seen.grant)]
        owners = [f"{p}:{seen.owner[p]}" for p in bits(seen.owned)]
        return (
            f"grant[{','.join(grants)}] invalid={seen.invalid:#x} retry={seen.retry:#x} "
            f"owned[{','.join(owners)}] closing={seen.closing:#x} tmr_err={seen.tmr_err}"
        )

    # QUERIES COMMON TO EVERY STATE
    def agreed(self, field):
        values = {getattr(s, field) for s in self.states}
        return values.pop() if len(values) == 1 else None

    def listed(self):
        return {frozenset(s.order) for s in self.states}

    # ONE CLOCK CYCLE
    def step(self, inputs):
        self.legal(inputs)
        following = {}
        for state in self.states:
            for result in self.successors(state, inputs):
                following[result] = None
        if len(following) > MAX_STATES:
            spread = {name: len({getattr(state, name) for state in following}) for name in State.__dataclass_fields__}
            raise ModelError(f"cycle {self.cycle}: {len(following)} open model states, stimulus too loose "
                             f"(distinct values per field {spread})")
        self.states = list(following)
        self.cycle += 1

    def legal(self, x):
        # The bench drives the allocator as the input and output ports would. A breach here is a
        # bench fault, so it is raised apart from model mismatches.
        own = self.states[0].own
        for p in range(self.n):
            if x.release >> p & 1 and own[p] == FREE:
                raise StimulusError(f"cycle {self.cycle}: release of free output {p}")
            if x.close >> p & 1 and own[p] != OWNED:
                raise StimulusError(f"cycle {self.cycle}: close of output {p} that is not owned")
            if x.close >> p & 1 and x.release >> p & 1:
                raise StimulusError(f"cycle {self.cycle}: close and release of output {p} together")
        for i in bits(x.load):
            if x.mask[i] == 0:
                raise StimulusError(f"cycle {self.cycle}: empty mask loaded on input {i}")
            if x.withdraw >> i & 1:
                raise StimulusError(f"cycle {self.cycle}: load and withdraw on input {i} together")
            if any(s.valid >> i & 1 for s in self.states):
                raise StimulusError(f"cycle {self.cycle}: load into occupied slot {i}")

    def successors(self, s, x):
        n = self.n
        free = x.up & sum(1 << p for p in range(n) if s.own[p] == FREE)

        # GRANT STAGE
        # The port is chosen by the link state of the previous cycle, and the current link
        # state only lets the grant go ahead, so a choice that has just gone down grants nothing.
        # An upset select register or link sample fails its check, and nothing is granted.
        grant_options = [(None, None)]
        own_free = sum(1 << p for p in range(n) if s.own[p] == FREE)
        if s.select is not None and not x.select_upset and not x.link_upset:
            chosen, candidate = s.select
            if s.valid >> chosen & 1:
                available = candidate & s.up_sampled & own_free
                if available:
                    if s.last is None:
                        ports = list(bits(available))
                    else:
                        ports = [first_from(available, (s.last + 1) % n, n)]
                    grant_options = [((chosen, p), (chosen, p) if x.up >> p & 1 else None) for p in ports]

        for attempt, grant in grant_options:
            granted_input = None if grant is None else grant[0]
            granted_port = None if grant is None else grant[1]
            # the select stage leaves out the attempted entry and port even when the live link stopped the grant
            attempted_input = None if attempt is None else attempt[0]
            attempted_port = None if attempt is None else attempt[1]

            # REMOVALS
            # A slot whose mask parity fails is refused with retry, and its mask is not read.
            withdrawn = x.withdraw & s.valid
            failed = x.mask_upset & s.valid
            emptied = 0
            for i in bits(s.valid & ~failed):
                if s.mask[i] & x.enable == 0:
                    emptied |= 1 << i
            if granted_input is not None:
                withdrawn &= ~(1 << granted_input)
                emptied &= ~(1 << granted_input)
                failed &= ~(1 << granted_input)
            refused = emptied | failed
            both = withdrawn & refused
            refusal_options = []
            for pick in range(1 << bin(both).count("1")):
                extra = 0
                for k, i in enumerate(bits(both)):
                    if pick >> k & 1:
                        extra |= 1 << i
                shown = (refused & ~both) | extra
                refusal_options.append((shown & emptied, shown & failed))
            removed = withdrawn | refused
            if granted_input is not None:
                removed |= 1 << granted_input

            # SELECT STAGE
            # The choice uses the link state of the previous cycle. The grant stage above checks
            # the current one, so a port that has just gone down is never granted.
            select_free = s.up_sampled & x.enable & own_free
            if attempted_port is not None:
                select_free &= ~(1 << attempted_port)
            oldest_high = None
            oldest_any = None
            for i in s.order:
                if removed >> i & 1 or i == attempted_input:
                    continue
                candidate = s.mask[i] & select_free
                if not candidate:
                    continue
                if oldest_any is None:
                    oldest_any = (i, candidate)
                if s.high >> i & 1 and oldest_high is None:
                    oldest_high = (i, candidate)
            select = oldest_high if oldest_high is not None else oldest_any
            if attempt is not None and grant is None:
                select = None  # a stopped grant selects nothing, so no younger request passes the older
            if x.link_upset:
                select = None  # the selection would read the upset link sample

            # INTAKE
            waiting = [i for i in range(n) if s.valid >> i & 1 and x.arm >> i & 1 and i not in s.order]
            proper = [i for i in waiting if not removed >> i & 1]
            intake_options = list(proper)
            if not waiting or len(proper) < len(waiting):
                intake_options.append(None)

            # AGING
            low_listed = [i for i in s.order if not s.high >> i & 1]
            counted = bool(granted_input is not None and s.high >> granted_input & 1 and low_listed)
            promote_bits = sum(1 << i for i in low_listed)
            variants = [s.late_promotion] if s.late_promotion is not None else [False, True]
            outcomes = {}
            for late in variants:
                promote, count = 0, s.count
                if late:
                    if count >= self.aging_limit:
                        promote, count = promote_bits, 0
                    elif counted:
                        count += 1
                elif counted:
                    count += 1
                    if count >= self.aging_limit:
                        promote, count = promote_bits, 0
                outcomes[late] = (promote, count)
            if s.late_promotion is None and outcomes[False] == outcomes[True]:
                aging_options = [(None, *outcomes[False])]
            else:
                aging_options = [(late, *outcome) for late, outcome in outcomes.items()]

            # OWNERSHIP
            own = list(s.own)
            owner = list(s.owner)
            for p in range(n):
                if x.release >> p & 1:
                    own[p] = FREE
                    owner[p] = None
                elif x.close >> p & 1 and own[p] == OWNED:
                    own[p] = CLOSING
            if granted_port is not None:
                own[granted_port] = OWNED
                owner[granted_port] = granted_input

            # SLOTS
            valid = s.valid & ~removed
            mask = list(s.mask)
            for i in bits(x.load):
                valid |= 1 << i
                mask[i] = x.mask[i]
            loaded_high = x.high & x.load

            for admitted in intake_options:
                wait = list(s.intake_wait)
                legal = True
                for i in range(n):
                    if i in waiting and i != admitted and not removed >> i & 1:
                        wait[i] += 1
                        if wait[i] > n - 1:
                            legal = False
                    else:
                        wait[i] = 0
                if not legal:
                    continue
                order = tuple(i for i in s.order if not removed >> i & 1)
                if admitted is not None:
                    order += (admitted,)
                for (late, promote, count), (invalid, retry) in product(aging_options, refusal_options):
                    high = ((s.high | promote) & ~removed & ~x.load) | loaded_high
                    yield State(
                        valid=valid,
                        mask=tuple(mask),
                        high=high,
                        order=order,
                        select=select,
                        own=tuple(own),
                        owner=tuple(owner),
                        last=s.last if granted_port is None else granted_port,
                        count=count,
                        intake_wait=tuple(wait),
                        rsp_grant=grant,
                        rsp_invalid=invalid,
                        rsp_retry=retry,
                        late_promotion=late,
                        up_sampled=x.up,
                    )
