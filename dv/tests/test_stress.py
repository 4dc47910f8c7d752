import cocotb

from env import Env
from traffic import EEP, EOP, LINKS, path_packet, payload, random_route


def cut_or_lost(packet, item):
    return {"may_cut": True, "may_vanish": True}


@cocotb.test()
@cocotb.parametrize(seed=[1101, 1103])
async def test_links_under_traffic(dut, seed):
    """Random traffic on every port while links drop on both sides, then strict traffic on every port."""
    env = Env(dut, seed=seed, watchdog=120_000)
    await env.start()
    rng = env.rng
    links = list(LINKS)

    groups = {}
    for header in rng.sample(range(32, 255), 12):
        groups[header] = rng.sample(links, rng.randint(1, 5))
        await env.set_entry(header, groups[header], delete=rng.random() < 0.5, high=rng.random() < 0.3)

    env.flags = cut_or_lost
    for port in LINKS:
        env.backpressure(ready=rng.choice([1.0, 0.7, 0.3]), gap=rng.choice([0.0, 0.2, 0.5]), ports=[port])
        for _ in range(14):
            if rng.random() < 0.6:
                chars = path_packet(random_route(rng, rng.randint(1, 16)), payload(rng, 0, 120))
            else:
                chars = [rng.choice(list(groups)), *payload(rng, 0, 120), rng.choice([EOP, EOP, EEP])]
            env.send(port, chars, delay=rng.randint(0, 10))

    drops = 0
    while env.busy() and drops < 60:
        await env.cycles(rng.randint(5, 60))
        env.drop_link(rng.randint(1, 16), err=rng.random() < 0.5, down=rng.randint(1, 60))
        drops += 1
    await env.drain()
    lost = env.board.stats["cut"] + env.board.stats["vanished"]
    input_cuts = sum(1 for _, _, cut, _ in env.rx_log if cut)
    env.log.info("%d link drops, %d packets cut at inputs, %d cut or lost at outputs, scoreboard %s",
                 drops, input_cuts, lost, dict(env.board.stats))
    assert drops > 10 and input_cuts > 0

    # every port must carry whole packets again
    env.flags = lambda packet, item: {}
    env.backpressure(ready=0.8, gap=0.1)
    before = env.board.stats["exact"]
    for port in LINKS:
        for target in rng.sample(links, 4):
            env.send(port, [target, port, target, *payload(rng, 0, 30), EOP])
    stats = await env.finish()
    assert stats["exact"] - before == 64, stats


def truncated_or_lost(packet, item):
    return {"may_truncate": True, "may_vanish": True}


@cocotb.test()
@cocotb.parametrize(seed=[1201, 1203])
async def test_timeouts_under_traffic(dut, seed):
    """Short timeouts fire under random traffic while codecs hold ready low, then strict traffic on every port.

    Which inputs time out is not predicted, so the timeout flags are not compared here.
    """
    env = Env(dut, seed=seed, watchdog=120_000)
    await env.start()
    rng = env.rng
    await env.set_timeout(8, 2)

    env.flags = truncated_or_lost
    env.backpressure(ready=0.8, gap=0.1)
    for port in LINKS:
        for _ in range(12):
            env.send(port, path_packet(random_route(rng, rng.randint(1, 16)), payload(rng, 0, 150)),
                     delay=rng.randint(0, 10))

    holds = 0
    while env.busy() and holds < 80:
        port = rng.randint(1, 16)
        env.hold(port)
        await env.cycles(rng.randint(5, 80))
        env.hold(port, False)
        holds += 1
    await env.drain()
    env.log.info("%d ready holds, scoreboard %s", holds, dict(env.board.stats))
    assert env.board.stats["truncated"] > 0

    await env.set_timeout(4000, 8)
    env.flags = lambda packet, item: {}
    before = env.board.stats["exact"]
    for port in LINKS:
        for target in rng.sample(list(LINKS), 4):
            env.send(port, [target, port, target, *payload(rng, 0, 30), EOP])
    stats = await env.finish()
    assert stats["exact"] - before == 64, stats
