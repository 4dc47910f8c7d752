import cocotb
from cocotb.triggers import RisingEdge

from env import Env
from model.wwk_model import IRQ_STATUS, TIMEOUT_FLAGS
from traffic import EEP, EOP

PRESCALE = 1
LIMIT = 4
TARGET = 5
OWNER = 1      # holds port 5 and times out against its ready
WAITER = 2     # waits for port 5 and races its own timeout
RELEASES = range(0, 16)  # cycles from the waiting header to the release of port 5
SETTLE = 24

ORDER = {"whole": 0, "eep": 1, "vanished": 2}


def body(tag, length):
    return [tag, *((tag + index) & 0xFF for index in range(1, length))]


async def watch_rx(env, codec, until, accepted):
    count = codec.rx_count
    while env.cycle < until:
        await RisingEdge(env.dut.clk)
        if codec.rx_count != count:
            count = codec.rx_count
            accepted.append(env.cycle)


def stall_start(accepted, header, length):
    """Last cycle of the unbroken run of transfers that began with the header, or None
    when the whole packet went in without a break."""
    last = header
    for count, cycle in enumerate(accepted):
        if cycle > last + 1:
            return last
        if count + 1 == length:
            return None
        last = cycle
    return last


async def sweep_point(env, release, point):
    await env.set_timeout(PRESCALE, LIMIT)
    env.hold(TARGET)
    base = len(env.tx_log[TARGET])

    # OWNER TIMES OUT ON PORT 5
    owned = body(0x10 + point, 60)
    first = env.send(OWNER, [TARGET, *owned, EOP], flags={"may_truncate": True})
    await env.until(lambda: first.end_cycle is not None, step=1, limit=400)
    env.model.note_timeout(OWNER)

    # WAITING PACKET AND RELEASE
    # The header and the release of ready are both placed from the event list, so the
    # release offset counts from the exact cycle in which the header is offered.
    waiting = body(0x80 + point, 30)
    header = env.cycle + 2
    item = None

    def offer():
        nonlocal item
        item = env.send(WAITER, [TARGET, *waiting, EOP], flags={"may_truncate": True, "may_vanish": True})

    env.bank.at(header, offer)
    env.bank.at(header + release, lambda: env.hold(TARGET, False))
    accepted = []
    await watch_rx(env, env.codec(WAITER), header + RELEASES.stop + SETTLE, accepted)
    assert item.start_cycle == header, f"header of input {WAITER} taken in cycle {item.start_cycle}, offered in {header}"
    stall = stall_start(accepted, header, len(waiting) + 2)

    # LATER TRAFFIC
    # One packet at a time, because a request that waits behind another for port 5
    # times out within a few cycles at this limit.
    after = {WAITER: body(0xC0 + point, 20), OWNER: body(0x40 + point, 20)}
    for source, chars in after.items():
        packet = [*chars, EOP]
        env.send(source, [TARGET, *packet])
        await env.until(lambda: [record.chars for record in env.tx_log[TARGET][-1:]] == [packet], step=1, limit=300)
    stats = await env.finish()

    # OUTCOME
    env.log.info("port %d carried %s", TARGET, env.tx_log[TARGET][base:])
    records = [record.chars for record in env.tx_log[TARGET][base:]]
    assert len(records) >= 3, records
    assert records[0][-1] == EEP and records[0][:-1] == owned[:len(records[0]) - 1], records[0]
    later = [[*chars, EOP] for chars in after.values()]
    assert records[-2:] == later, records
    middle = records[1:-2]
    if not middle:
        outcome = "vanished"
        sent = None
    elif len(middle) == 1 and middle[0] == [*waiting, EOP]:
        outcome = "whole"
        sent = None
    elif len(middle) == 1 and middle[0][-1] == EEP and middle[0][:-1] == waiting[:len(middle[0]) - 1]:
        outcome = "eep"
        sent = len(middle[0]) - 1
    else:
        raise AssertionError(f"release {release}: port {TARGET} carried {records}")

    wanted = {"exact": 2, "truncated": 1}
    if outcome == "whole":
        wanted["exact"] += 1
    elif outcome == "eep":
        wanted["truncated"] += 1
    got = {key: stats.get(key, 0) for key in wanted}
    assert got == wanted, (release, outcome, stats)
    if outcome == "vanished":
        assert stats.get("vanished", 0) + stats["unmatched_optional"] == 1, stats

    # only a timeout of input 2 can withdraw or abandon its packet here
    if outcome != "whole":
        env.model.note_timeout(WAITER)
    await env.check_registers([TIMEOUT_FLAGS, IRQ_STATUS])
    offset = None if stall is None else header + release - stall - LIMIT * PRESCALE
    return outcome, offset, sent


@cocotb.test()
async def test_grant_race(dut):
    """A waiting request times out in a window around the grant of its port."""
    env = Env(dut, seed=1701, watchdog=10_000)
    await env.start()

    results = []
    for point, release in enumerate(RELEASES):
        if point:
            await env.reset()
        outcome, offset, sent = await sweep_point(env, release, point)
        expiry = "input never stalled" if offset is None else f"{offset:+d} from nominal expiry"
        shown = outcome if sent is None else f"{outcome} after {sent} characters"
        env.log.info("release %2d cycles after the header (%s): %s", release, expiry, shown)
        results.append((release, outcome))

    for kind in ORDER:
        env.log.info("%s at releases %s", kind, [release for release, outcome in results if outcome == kind])

    outcomes = {outcome for _, outcome in results}
    assert {"eep", "vanished"} <= outcomes, f"the sweep did not cross the race: {results}"

    # the grant moves later with the release, and the expiry stays put
    ranks = [ORDER[outcome] for _, outcome in results]
    assert ranks == sorted(ranks), f"outcomes out of order along the sweep: {results}"
