import cocotb

from env import Env
from traffic import EEP, EOP, LINKS, path_packet, payload, random_route

PACKETS_PER_INPUT = 24


async def shuffle_backpressure(env, rounds, period):
    for _ in range(rounds):
        for port in LINKS:
            env.backpressure(ready=env.rng.choice([1.0, 0.9, 0.6, 0.3]),
                             gap=env.rng.choice([0.0, 0.1, 0.4]), ports=[port])
        await env.cycles(period)


@cocotb.test()
@cocotb.parametrize(seed=[101, 103, 107])
async def test_path_random(dut, seed):
    """Use case 1: random path-addressed packets under random backpressure match the model."""
    env = Env(dut, seed=seed, watchdog=120_000)
    await env.start()
    rng = env.rng

    sent = 0
    for port in LINKS:
        for _ in range(PACKETS_PER_INPUT):
            end = EEP if rng.random() < 0.05 else EOP
            route = random_route(rng, rng.randint(1, 16))
            delay = rng.randint(1, 30) if rng.random() < 0.2 else 0
            env.send(port, path_packet(route, payload(rng, 0, 300), end), delay=delay)
            sent += 1

    cocotb.start_soon(shuffle_backpressure(env, rounds=12, period=400))
    stats = await env.finish()
    assert stats["exact"] == sent, stats
    assert env.board.stats["expected"] == sent


@cocotb.test()
async def test_path_hotspot(dut):
    """Every input sends to the same four outputs, so packets queue on each port."""
    env = Env(dut, seed=102, watchdog=120_000)
    await env.start()
    rng = env.rng
    env.backpressure(ready=0.7, gap=0.1)

    sent = 0
    for port in LINKS:
        for _ in range(12):
            target = rng.choice([2, 7, 11, 16])
            env.send(port, path_packet(random_route(rng, target), payload(rng, 0, 60)))
            sent += 1

    stats = await env.finish()
    assert stats["exact"] == sent, stats
