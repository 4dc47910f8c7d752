import cocotb

from env import Env
from model.wwk_model import CMD_DROPPED, INVALID_FLAGS, IRQ_STATUS, TIMECODE, TIMEOUT_FLAGS, TIMEOUT_LIMIT
from traffic import EOP, LINKS

OWNER = 2       # holds the target output first
WAITER = 3      # requests the target output while the owner holds it
TARGET = 7
OWNER_BYTES = 36
WAITER_BYTES = 20
DOWN = 15       # cycles with link-up low after a loss
MARGIN = 2      # offsets swept beyond the reference round's end markers
FALL, PULSE = "fall", "pulse"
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

async def grant_round(env, loss=None, kind=FALL):
    """The owner and the waiter send to the target on a freshly reset router, and the target
    link is lost `loss` cycles after the round starts. Returns the round's start, the cycle
    the link returned, the target's records and its transfers as (cycle, character), with
    cycles counted from the start."""
    await env.reset()
    await env.write(TIMEOUT_LIMIT, 0)
    start = env.cycle
    first = len(env.tx_log[TARGET])
    codec = env.codec(TARGET)
    codec.trace = []

    # Both packets may be cut on the wire or dropped by the loss. What they did is judged
    # by the caller.
    env.bank.at(start + 2, lambda: env.send(OWNER, [TARGET, *OWNED], flags={"may_cut": True}))
    env.bank.at(start + 6, lambda: env.send(WAITER, [TARGET, *WAITING], flags={"may_cut": True}))
    back = None if loss is None else lose_link(env, TARGET, kind, start + loss)

    await env.cycles(8)
    await env.finish()
    await env.check_registers(FLAGS)

    trace = [(cycle - start, char) for cycle, char in codec.trace]
    codec.trace = None
    return start, back, env.tx_log[TARGET][first:], trace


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
    start, _, records, reference = await grant_round(env)
    assert [record.chars for record in records] == [OWNED, WAITING], records
    owner_end = records[0].end - start
    waiter_first = records[1].first_valid - start
    env.log.info("without a loss the owner's EOP leaves in cycle %d and the waiter's packet starts in cycle %d",
                 owner_end, waiter_first)

    # SWEEP
    outcomes = {FALL: {}, PULSE: {}}
    losses = range(owner_end - MARGIN, waiter_first + MARGIN + 1)
    for loss in losses:
        for kind in (FALL, PULSE):
            start, back, records, _ = await grant_round(env, loss, kind)
            outcomes[kind][loss] = judge_round(loss, kind, start, back, records, reference)
        env.log.info("loss %d: waiter's packet %s after a fall, %s after a pulse",
                     loss, outcomes[FALL][loss], outcomes[PULSE][loss])

    # OUTCOME
    # A loss up to the waiter's grant cycle keeps its packet whole, and a later one drops
    # it. A pulse is a loss in its own cycle, so it must leave what a fall leaves.
    for kind in (FALL, PULSE):
        sequence = [outcomes[kind][loss] for loss in losses]
        whole = sequence.count("whole")
        assert 0 < whole < len(sequence), f"the sweep did not cross the grant ({kind}): {sequence}"
        assert sequence == ["whole"] * whole + ["dropped"] * (len(sequence) - whole), \
            f"outcomes out of order along the sweep ({kind}): {sequence}"
        env.log.info("%s: the last loss that keeps the waiter whole is in cycle %d", kind, losses[whole - 1])
    differ = [loss for loss in losses if outcomes[FALL][loss] != outcomes[PULSE][loss]]
    assert not differ, "; ".join(f"loss in cycle {loss}: waiter's packet {outcomes[FALL][loss]} after a fall, "
                                 f"{outcomes[PULSE][loss]} after a pulse" for loss in differ)


# TIME-CODE ON A LINK LOST AFTER ITS ARRIVAL

@cocotb.test()
async def test_timecode_on_lost_link(dut):
    """A code arrives one cycle before the link of one destination falls or pulses an error."""
    env = Env(dut, seed=2302, watchdog=5_000)
    await env.start()
    seen = {}
    check = env.timecodes_out

    def timecodes_out(cycle, codes):
        for port, code in codes.items():
            seen.setdefault(port, []).append(code)
        check(cycle, codes)

    env.timecodes_out = timecodes_out

    for source, lost, flags in ((1, 5, 0x40), (16, 9, 0x80), (4, 3, 0xC0), (12, 13, 0x00)):
        for kind in (FALL, PULSE):
            seen.clear()
            code = flags | (env.model.last_timecode + 1) & 0x3F
            # loss in the cycle after the arrival, in which the code is compared
            arrival = env.send_timecodes({source: code}, cycle=env.cycle + 2)
            back = lose_link(env, lost, kind, arrival + 1)
            await env.cycles(back - env.cycle + 4)

            # every port up and enabled, except the source and the lost link
            where = f"code {code:#04x} from port {source}, port {lost} lost by a {kind}"
            wanted = {port: [code] for port in LINKS if port not in (source, lost)} if env.model.timecode else {}
            assert seen == wanted, f"{where}: sent to {sorted(seen)}, expected {sorted(wanted)}"
            await env.read(TIMECODE)

    await env.finish()
    await env.check_registers(FLAGS)
