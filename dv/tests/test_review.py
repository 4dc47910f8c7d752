import cocotb

from env import Env
from model.wwk_model import IRQ_STATUS, TIMEOUT_FLAGS
from traffic import EEP, EOP

OUTPUT_BUFFER = 2
AGING_LIMIT = 4
PRESCALE = 16
LIMIT = 2
EXPIRY = (LIMIT + 1) * PRESCALE


def body(tag, length):
    return [tag, *((tag + index) & 0xFF for index in range(1, length))]


@cocotb.test()
async def test_dr1_back_to_back(dut):
    """DR-1: one input sends to a slow output and then to a fast one."""
    env = Env(dut, seed=501, watchdog=30_000)
    await env.start()
    env.codec(5).ready_prob = 0.15
    env.codec(5).trace = []

    first = body(0x10, 40)
    second = body(0x80, 40)
    env.send(3, [5, *first, EOP])
    env.send(3, [7, *second, EOP])
    stats = await env.finish()
    assert stats["exact"] == 2, stats

    # the second packet may start only once the first one's end marker left the input,
    # and then at most the output buffer of port 5 still holds characters of the first
    start = env.tx_log[7][0].first_valid
    sent = sum(1 for cycle, _ in env.codec(5).trace if cycle < start)
    env.log.info("port 7 started in cycle %d, when port 5 had sent %d of %d characters",
                 start, sent, len(first) + 1)
    assert sent >= len(first) + 1 - OUTPUT_BUFFER, (sent, start)


@cocotb.test()
async def test_dr2_timeout_with_queued_packet(dut):
    """DR-2: timeout while the codec holds ready low and a second packet waits behind it."""
    env = Env(dut, seed=502, watchdog=20_000)
    await env.start()
    await env.set_timeout(PRESCALE, LIMIT)

    env.hold(5)
    first = body(0x20, 80)
    second = body(0x90, 30)
    env.send(3, [5, *first, EOP], flags={"may_truncate": True})
    env.send(3, [7, *second, EOP])
    await env.until(lambda: env.tx_log[7], limit=EXPIRY * 4 + 400)
    env.model.note_timeout(3)
    released = env.cycle
    await env.cycles(20)
    env.hold(5, False)

    stats = await env.finish()
    assert stats["truncated"] == 1 and stats["exact"] == 1, stats
    records = env.tx_log[5]
    env.log.info("port 5 carried %s, port 7 finished in cycle %d, ready of port 5 released in cycle %d",
                 records, env.tx_log[7][0].end, released + 20)
    assert len(records) == 1 and records[0].chars[-1] == EEP
    assert env.tx_log[7][0].chars == [*second, EOP]
    await env.check_registers([TIMEOUT_FLAGS, IRQ_STATUS])


@cocotb.test()
async def test_dr3_stale_tail(dut):
    """DR-3: the link drops while the output holds the tail of a finished packet."""
    env = Env(dut, seed=503, watchdog=20_000)
    await env.start()

    first = body(0x30, 10)
    env.codec(5).hold_after = len(first) - 1
    env.send(3, [5, *first, EOP], flags={"may_cut": True})
    await env.until(lambda: env.codec(5).ready_hold)
    await env.cycles(30)
    env.drop_link(5, err=True, down=30)
    await env.cycles(50)
    env.hold(5, False)

    second = body(0xA0, 12)
    env.send(4, [5, *second, EOP])
    stats = await env.finish()
    records = env.tx_log[5]
    env.log.info("port 5 carried %s", records)
    assert stats["cut"] == 1 and stats["exact"] == 1, stats
    assert records[0].cut and len(records[0].chars) == len(first) - 1
    assert len(records) == 2 and records[1].chars == [*second, EOP]


@cocotb.test()
async def test_dr3_owned(dut):
    """DR-3: the link drops in the middle of a packet, and the next packets to the port arrive whole."""
    env = Env(dut, seed=504, watchdog=20_000)
    await env.start()

    first = body(0x40, 200)
    env.codec(5).drop_after = (50, False, 20)
    env.send(3, [5, *first, EOP], flags={"may_cut": True})
    third = body(0xC0, 20)
    env.send(3, [5, *third, EOP])
    await env.cycles(20)
    second = body(0xB0, 20)
    env.send(4, [5, *second, EOP])

    stats = await env.finish()
    records = env.tx_log[5]
    env.log.info("port 5 carried %s", records)
    assert stats["cut"] == 1 and stats["exact"] == 2, stats
    assert records[0].cut and records[0].chars == first[:len(records[0].chars)]
    assert all(not record.cut for record in records[1:]) and len(records) == 3


@cocotb.test()
async def test_dr3_closing(dut):
    """DR-3: the link drops while the output waits to write the EEP of an abandoned packet."""
    env = Env(dut, seed=505, watchdog=20_000)
    await env.start()
    await env.set_timeout(PRESCALE, LIMIT)

    env.hold(5)
    first = body(0x50, 60)
    item = env.send(3, [5, *first, EOP], flags={"may_truncate": True, "may_cut": True, "may_vanish": True})
    await env.until(lambda: item.end_cycle is not None, limit=EXPIRY * 4 + 400)
    env.model.note_timeout(3)
    await env.cycles(10)
    env.drop_link(5, err=False, down=30)
    await env.cycles(40)
    env.hold(5, False)

    second = body(0xD0, 16)
    env.send(4, [5, *second, EOP])
    stats = await env.finish()
    records = env.tx_log[5]
    env.log.info("port 5 carried %s", records)
    assert stats["exact"] == 1, stats
    assert [record.chars for record in records] == [[*second, EOP]]
    await env.check_registers([TIMEOUT_FLAGS])


@cocotb.test()
async def test_dr5_timeouts_on_one_tick(dut):
    """DR-5: timeouts fire on several inputs at once, before and after their grants."""
    env = Env(dut, seed=505, watchdog=20_000)
    await env.start()
    await env.set_timeout(PRESCALE * 2, LIMIT)

    for port in (9, 10):
        env.drop_link(port, err=False, down=400)
    env.hold(11)
    env.hold(12)
    await env.cycles(4)

    waiting = {1: 9, 2: 10}
    granted = {3: 11, 4: 12}
    for source, target in waiting.items():
        env.send(source, [target, *body(source, 50), EOP], flags={"may_vanish": True})
    for source, target in granted.items():
        env.send(source, [target, *body(source, 50), EOP], flags={"may_truncate": True})
    await env.until(lambda: all(not env.codec(port).rx_busy for port in (1, 2, 3, 4)), limit=600)
    for source in (1, 2, 3, 4):
        env.model.note_timeout(source)
    env.hold(11, False)
    env.hold(12, False)
    await env.cycles(420)

    # every input and output must work normally afterwards
    for source, target in {**waiting, **granted}.items():
        env.send(source, [target, *body(0x80 + source, 20), EOP])
    stats = await env.finish()
    assert stats["truncated"] == 2 and stats["exact"] == 4, stats
    for target in (9, 10):
        assert [record.chars for record in env.tx_log[target]] == [[*body(0x80 + target - 8, 20), EOP]]
    for target in (11, 12):
        assert env.tx_log[target][0].chars[-1] == EEP
    await env.check_registers([TIMEOUT_FLAGS, IRQ_STATUS])


@cocotb.test()
async def test_dr9_distinct_ports(dut):
    """DR-9: requests for distinct ports that free up together are granted on consecutive cycles."""
    env = Env(dut, seed=509, watchdog=20_000)
    await env.start()

    targets = (5, 6, 7, 8)
    for port in targets:
        env.drop_link(port, err=False, down=200, cycle=env.cycle + 2)
    await env.cycles(6)

    # two requests per port, older first, one header a cycle
    sources = {}
    for offset, source in enumerate(range(9, 17)):
        target = targets[offset // 2]
        sources[source] = target
        env.send(source, [target, *body(source, 100), EOP], delay=offset)
    stats = await env.finish()
    assert stats["exact"] == 8, stats

    starts = {port: env.tx_log[port][0].first_valid for port in targets}
    spread = max(starts.values()) - min(starts.values())
    env.log.info("first characters on ports 5 to 8 in cycles %s, spread %d cycles",
                 [starts[port] for port in targets], spread)
    assert spread <= len(targets) - 1, starts

    # the older request of each pair goes first
    for port in targets:
        older = min(source for source, target in sources.items() if target == port)
        assert env.tx_log[port][0].chars[0] == older, (port, env.tx_log[port][0])


@cocotb.test()
async def test_dr6_low_priority_not_starved(dut):
    """DR-6: a low-priority request waiting behind streams of high-priority packets is served."""
    env = Env(dut, seed=506, watchdog=40_000)
    await env.start()
    await env.set_entry(33, [5], delete=True, high=True)

    for source in (1, 2):
        for index in range(30):
            env.send(source, [33, source, index, *body(0x40, 6), EOP])
    await env.cycles(60)
    low = env.send(3, [5, 3, *body(0x70, 6), EOP])
    stats = await env.finish()
    assert stats["exact"] == 61, stats

    # count the high-priority packets that started on port 5 after the low header arrived
    records = env.tx_log[5]
    position = next(index for index, record in enumerate(records) if record.chars[0] == 3)
    passed = sum(1 for record in records[:position] if record.first_valid > low.start_cycle)
    env.log.info("low-priority packet waited from cycle %d, %d high-priority packets went first",
                 low.start_cycle, passed)
    assert passed <= AGING_LIMIT + 1, passed
