import cocotb

from env import Env
from model.wwk_model import SCRUB_PERIOD
from traffic import EOP, LINKS, payload, table_address

PATH_LATENCY = 5
LOGICAL_LATENCY = 8
GROUP_BUSY = 0.95


async def one_latency(env, source, header, target):
    before = len(env.tx_log[target])
    item = env.send(source, [header, 0x11, 0x22, EOP])
    await env.until(lambda: len(env.tx_log[target]) > before, step=1, limit=200)
    await env.cycles(4)
    return env.tx_log[target][before].first_valid - item.start_cycle


@cocotb.test()
async def test_latency(dut):
    """Header to first character with the output idle: path and logical addresses."""
    env = Env(dut, seed=701, watchdog=30_000)
    await env.start()
    await env.set_entry(100, [9], delete=True)
    await env.set_entry(101, [10], delete=False, high=True)
    await env.set_entry(102, [11, 12], delete=True)

    path = [await one_latency(env, source, target, target)
            for source, target in ((1, 2), (3, 16), (16, 1), (8, 8), (5, 12), (12, 5))]
    logical = [await one_latency(env, source, header, target)
               for source, header, target in ((1, 100, 9), (2, 101, 10), (16, 100, 9), (7, 101, 10))]

    # scrubbing and table-window reads must not delay a lookup
    await env.write(SCRUB_PERIOD, 1)
    busy = True

    async def table_reads():
        while busy:
            await env.read(table_address(env.rng.randint(32, 254)))

    reader = cocotb.start_soon(table_reads())
    logical_busy = [await one_latency(env, source, header, target)
                    for source, header, target in ((3, 100, 9), (4, 101, 10), (5, 100, 9), (6, 101, 10))]
    busy = False
    await reader

    env.log.info("header to first character, path: %s (limit %d)", path, PATH_LATENCY)
    env.log.info("header to first character, logical: %s (limit %d)", logical, LOGICAL_LATENCY)
    env.log.info("header to first character, logical with scrubbing and table reads: %s", logical_busy)
    stats = await env.finish()
    assert stats["exact"] == 14, stats
    assert max(path) <= PATH_LATENCY, path
    assert max(logical + logical_busy) <= LOGICAL_LATENCY, (logical, logical_busy)


@cocotb.test()
async def test_permutation_throughput(dut):
    """Under a permutation of 16 long packets every port moves one character per cycle."""
    env = Env(dut, seed=702, watchdog=30_000)
    await env.start()
    targets = list(LINKS)
    env.rng.shuffle(targets)
    for source, target in zip(LINKS, targets):
        env.send(source, [target, *payload(env.rng, 2000, 2000), EOP])

    await env.until(lambda: all(env.codec(port).tx_count > 0 for port in LINKS), step=1, limit=200)
    await env.cycles(40)
    start = env.cycle
    sent = {port: env.codec(port).tx_count for port in LINKS}
    taken = {port: env.codec(port).rx_count for port in LINKS}
    await env.cycles(1000)
    window = env.cycle - start
    tx_rate = {port: (env.codec(port).tx_count - sent[port]) / window for port in LINKS}
    rx_rate = {port: (env.codec(port).rx_count - taken[port]) / window for port in LINKS}
    env.log.info("permutation %s, window of %d cycles", targets, window)
    env.log.info("characters per cycle out: min %.4f, per port %s", min(tx_rate.values()),
                 {port: round(rate, 4) for port, rate in tx_rate.items()})
    env.log.info("characters per cycle in: min %.4f", min(rx_rate.values()))

    stats = await env.finish()
    assert stats["exact"] == 16, stats
    assert min(tx_rate.values()) == 1.0, tx_rate
    assert min(rx_rate.values()) == 1.0, rx_rate


@cocotb.test()
async def test_group_busy(dut):
    """Four inputs contending for a four-port group keep every port of it busy."""
    env = Env(dut, seed=703, watchdog=40_000)
    await env.start()
    group = (9, 10, 11, 12)
    await env.set_entry(200, group, delete=True)
    for source in (1, 2, 3, 4):
        for _ in range(40):
            env.send(source, [200, *payload(env.rng, 0, 300), EOP])

    await env.cycles(300)
    start = env.cycle
    sent = {port: env.codec(port).tx_count for port in group}
    await env.cycles(3000)
    window = env.cycle - start
    busy = {port: (env.codec(port).tx_count - sent[port]) / window for port in group}
    queued = [len(env.codec(source).queue) for source in (1, 2, 3, 4)]
    env.log.info("group ports busy over %d cycles: %s (target %.2f), packets still queued %s",
                 window, {port: round(value, 4) for port, value in busy.items()}, GROUP_BUSY, queued)

    stats = await env.finish()
    assert stats["exact"] == 160, stats
    assert min(queued) > 0, "the inputs ran dry inside the window"
    assert min(busy.values()) >= GROUP_BUSY, busy
