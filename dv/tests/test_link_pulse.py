import cocotb
from cocotb.triggers import RisingEdge

from env import TIMECODE_DEADLINE, Env
from model.wwk_model import (
    CMD_DROPPED, INVALID_FLAGS, IRQ_STATUS, PORT_ENABLE, TIMECODE, TIMEOUT_FLAGS, TIMEOUT_LIMIT,
)
from traffic import EOP, LINKS

OWNER = 2       # holds the target output first
WAITER = 3      # requests the target output while the owner holds it
TARGET = 7
OWNER_BYTES = 36
WAITER_BYTES = 20
DOWN = 15       # cycles with link-up low after a loss
MARGIN = 2      # offsets swept beyond the reference round's end markers
GRANT_TO_TX = 2  # grant to the first valid character, with that character already in the input
ALL_ENABLED = 0x1FFFF
FALL, PULSE, RETURN = "fall", "pulse", "return"
FLAGS = [INVALID_FLAGS, TIMEOUT_FLAGS, CMD_DROPPED, IRQ_STATUS]


def body(tag, length):
    return [(tag + index) & 0xFF for index in range(length)]


OWNED = [*body(0x10, OWNER_BYTES), EOP]
WAITING = [*body(0x80, WAITER_BYTES), EOP]


def lose_link(env, port, kind, cycle):
    """A fall of link-up in `cycle`, or an error pulse in `cycle` with link-up low from the
    next one, as the codec does. Returns the first cycle with the link up again."""
    env.drop_link(port, err=kind == PULSE, down=DOWN, cycle=cycle)
    return cycle + (kind == PULSE) + DOWN


# GRANT IN THE CYCLE OF A LOSS

async def watch_rx(env, codec, cycles):
    count = codec.rx_count
    while True:
        await RisingEdge(env.dut.clk)
        if codec.rx_count != count:
            count = codec.rx_count
            cycles.append(env.cycle)


async def grant_round(env, loss=None, kind=FALL):
    """The owner and the waiter send to the target on a freshly reset router, and the target
    link is lost `loss` cycles after the round starts. Returns the round's start, the cycle
    the link returned, the cycles of the waiter's transfers on rx, the target's records and
    its transfers as (cycle, character). Transfers count cycles from the start."""
    await env.reset()
    await env.write(TIMEOUT_LIMIT, 0)
    start = env.cycle
    first = len(env.tx_log[TARGET])
    codec = env.codec(TARGET)
    codec.trace = []
    taken = []
    watcher = cocotb.start_soon(watch_rx(env, env.codec(WAITER), taken))

    # Both packets may be cut on the wire or dropped by the loss. What they did is judged
    # by the caller.
    env.bank.at(start + 2, lambda: env.send(OWNER, [TARGET, *OWNED], flags={"may_cut": True}))
    env.bank.at(start + 6, lambda: env.send(WAITER, [TARGET, *WAITING], flags={"may_cut": True}))
    back = None if loss is None else lose_link(env, TARGET, kind, start + loss)

    await env.cycles(8)
    await env.finish()
    await env.check_registers(FLAGS)

    watcher.cancel()
    trace = [(cycle - start, char) for cycle, char in codec.trace]
    codec.trace = None
    return start, back, [cycle - start for cycle in taken], env.tx_log[TARGET][first:], trace


def judge_round(loss, kind, start, back, records, reference):
    """Outcome of the waiter's packet in one round, "whole" or "dropped", after checking
    the round against the reference round without a loss."""
    where = f"loss {loss} ({kind})"

    # Up to the loss the target carries what it carried without one. The codec ignores the
    # character offered in the loss cycle.
    before = [char for cycle, char in reference if cycle < loss]
    owner_sent = before[:len(OWNED)]
    waiter_sent = before[len(OWNED):]

    assert records, f"{where}: nothing left on port {TARGET}"
    owner = records[0]
    assert owner.chars == owner_sent, f"{where}: the owner's packet left as {owner}, expected {owner_sent}"
    assert owner.cut == (owner_sent != OWNED), f"{where}: the owner's packet left as {owner}"

    rest = records[1:]
    if waiter_sent:
        assert len(rest) == 1 and rest[0].cut and rest[0].chars == waiter_sent, \
            f"{where}: the waiter's packet was on the wire at the loss and left as {rest}"
        return "dropped"
    if not rest:
        return "dropped"
    assert len(rest) == 1 and not rest[0].cut and rest[0].chars == WAITING, \
        f"{where}: port {TARGET} carried {rest} after the owner's packet"
    assert rest[0].first_valid >= back, \
        f"{where}: the waiter's packet began in cycle {rest[0].first_valid - start}, before the link returned " \
        f"in cycle {back - start}"
    return "whole"


@cocotb.test()
async def test_grant_in_loss_cycle(dut):
    """A fall of link-up or an error pulse in each cycle around the end of the owner's packet."""
    env = Env(dut, seed=2301, watchdog=20_000)
    await env.start()

    # REFERENCE ROUND
    start, _, taken, records, reference = await grant_round(env)
    assert [record.chars for record in records] == [OWNED, WAITING], records
    owner_end = records[0].end - start
    waiter_first = records[1].first_valid - start
    grant = waiter_first - GRANT_TO_TX
    env.log.info("without a loss the owner's EOP leaves in cycle %d and the waiter's packet starts in cycle %d, "
                 "so its grant was in cycle %d", owner_end, waiter_first, grant)

    # The grant cycle is read off tx only for a packet whose next character already waits
    # in its input. The path header is deleted, so that is the second character on rx.
    assert len(taken) == len(WAITING) + 1, f"the waiter's input took {len(taken)} characters"
    assert taken[1] < grant, \
        f"the waiter's first data character went in on rx in cycle {taken[1]}, not before its grant in cycle {grant}"
    env.log.info("the waiter's header went in on rx in cycle %d, its first data character in cycle %d, "
                 "and %d characters by the grant", taken[0], taken[1], sum(cycle < grant for cycle in taken))

    # SWEEP
    outcomes = {FALL: {}, PULSE: {}}
    losses = range(owner_end - MARGIN, waiter_first + MARGIN + 1)
    assert grant in losses and grant + 1 in losses, f"the sweep {losses} misses the grant in cycle {grant}"
    for loss in losses:
        for kind in (FALL, PULSE):
            start, back, _, records, _ = await grant_round(env, loss, kind)
            outcomes[kind][loss] = judge_round(loss, kind, start, back, records, reference)
        env.log.info("loss %d: waiter's packet %s after a fall, %s after a pulse",
                     loss, outcomes[FALL][loss], outcomes[PULSE][loss])

    # OUTCOME
    # A loss up to the grant cycle leaves the waiter to wait for the link, because the grant
    # checks the live link state. A loss after it finds the output granted and drops the
    # packet. A pulse is a loss in its own cycle, so it must leave what a fall leaves.
    wrong = []
    for kind in (FALL, PULSE):
        for loss in losses:
            expected = "whole" if loss <= grant else "dropped"
            if outcomes[kind][loss] != expected:
                wrong.append(f"loss in cycle {loss} ({kind}): waiter's packet {outcomes[kind][loss]}, "
                             f"expected {expected}")
    assert not wrong, f"grant in cycle {grant}: " + "; ".join(wrong)
    differ = [loss for loss in losses if outcomes[FALL][loss] != outcomes[PULSE][loss]]
    assert not differ, "; ".join(f"loss in cycle {loss}: waiter's packet {outcomes[FALL][loss]} after a fall, "
                                 f"{outcomes[PULSE][loss]} after a pulse" for loss in differ)


# TIME-CODE AROUND A LINK CHANGE

class LinkPins:
    """link_up_i, link_err_i and tc_valid_i as driven in each cycle"""

    def __init__(self, env):
        self.env = env
        self.driven = {}
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            self.driven[self.env.cycle] = tuple(int(signal.value) for signal in
                                                (dut.link_up, dut.link_err, dut.tc_valid_in))

    def usable(self, port, cycle):
        up, err, _ = self.driven[cycle]
        return bool(up >> (port - 1) & 1) and not err >> (port - 1) & 1

    def arrived(self, port, cycle):
        return bool(self.driven[cycle][2] >> (port - 1) & 1)

    def destinations(self, source, enabled, cycle, pulses=True):
        """Ports up and enabled in `cycle`, except the source. A port with an error pulse
        counts as down unless `pulses` is clear."""
        up = self.usable if pulses else lambda port, cycle: bool(self.driven[cycle][0] >> (port - 1) & 1)
        return {port for port in LINKS if port != source and port in enabled and up(port, cycle)}


def change_link(env, port, kind, cycle):
    """A fall or a pulse in `cycle` as lose_link, or a link down since DOWN cycles before
    that comes back in `cycle`. Returns the first cycle with the link up again."""
    if kind == RETURN:
        env.drop_link(port, err=False, down=DOWN, cycle=cycle - DOWN)
        return cycle
    return lose_link(env, port, kind, cycle)


@cocotb.test()
async def test_timecode_on_lost_link(dut):
    """A code arrives around a fall, a pulse or a return of the link of one destination."""
    env = Env(dut, seed=2302, watchdog=10_000)
    await env.start()
    pins = LinkPins(env)
    seen = {}
    check = env.timecodes_out

    def timecodes_out(cycle, codes):
        for port, code in codes.items():
            seen.setdefault(port, []).append(code)
        check(cycle, codes)

    env.timecodes_out = timecodes_out
    told_apart = set()

    for source, lost, disabled, flags in ((1, 5, 6, 0x40), (16, 9, 2, 0x80), (4, 3, 11, 0xC0), (12, 13, 16, 0x00)):
        enable = ALL_ENABLED & ~(1 << disabled)
        await env.write(PORT_ENABLE, enable)
        enabled = {port for port in LINKS if enable >> port & 1}

        # the change from the cycle before the arrival to the cycle after the compare
        for kind in (FALL, PULSE, RETURN):
            for offset in range(-1, 3):
                seen.clear()
                code = flags | (env.model.last_timecode + 1) & 0x3F
                arrival = env.send_timecodes({source: code}, cycle=env.cycle + DOWN + 4)
                compare = arrival + 1
                back = change_link(env, lost, kind, arrival + offset)
                await env.cycles(max(back, arrival + TIMECODE_DEADLINE) - env.cycle + 4)
                where = f"code {code:#04x} from port {source} in cycle {arrival}, {kind} of port {lost} " \
                        f"in cycle {arrival + offset}"

                # STIMULUS
                assert pins.arrived(source, arrival), f"{where}: tc_valid_i was not driven"
                if kind == RETURN and offset == 1:
                    assert not pins.usable(lost, arrival) and pins.usable(lost, compare), \
                        f"{where}: the link was not down in the arrival cycle and up in the compare cycle"

                # Filtering by the arrival cycle's link state, by both cycles' or by link-up
                # alone must give other ports in some case of the sweep, or the sweep could
                # not tell those rules from the right one.
                by_compare = pins.destinations(source, enabled, compare)
                by_arrival = pins.destinations(source, enabled, arrival)
                if by_arrival != by_compare:
                    told_apart.add("arrival cycle")
                if by_arrival & by_compare != by_compare:
                    told_apart.add("both cycles")
                if pins.destinations(source, enabled, compare, pulses=False) != by_compare:
                    told_apart.add("link-up alone")

                # COPIES
                wanted = {port: [code] for port in sorted(by_compare)} if env.model.timecode else {}
                assert seen == wanted, f"{where}: sent to {sorted(seen)}, expected {sorted(wanted)}"
                late = sorted(port for port, queue in env.tc_pending.items() if queue)
                assert not late, f"{where}: the model still expects copies on ports {late}"
                await env.read(TIMECODE)

    await env.write(PORT_ENABLE, ALL_ENABLED)
    await env.finish()
    await env.check_registers(FLAGS)
    assert told_apart == {"arrival cycle", "both cycles", "link-up alone"}, \
        f"the sweep told the compare-cycle rule only from the rules by {sorted(told_apart)}"
