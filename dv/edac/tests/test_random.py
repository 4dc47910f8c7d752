import cocotb

from edac_agents import random_request
from edac_env import EdacEnv
from edac_model import CTRL, CTRL_SCRUB_EN, CTRL_WB_EN, SCRUB_PERIOD, Request


def word_run(rng, config, length):
    """Requests that all hit one word: writes, partial writes and reads mixed."""
    addr = rng.randrange(config.words)
    return [random_request(rng, config, addr=addr, reads=0.35, partials=0.4) for _ in range(length)]


def traffic(rng, config, count, past=0.02, runs=0.3):
    """Random requests over every bank, a share of them in runs on one word."""
    requests = []
    while len(requests) < count:
        if rng.random() < runs:
            requests += word_run(rng, config, rng.randint(2, 8))
        else:
            requests.append(random_request(rng, config, past=past))
    return requests[:count]


async def random_phase(env, count, rsp_ready, req_gap, period):
    env.backpressure(rsp_ready=rsp_ready, req_gap=req_gap)
    await env.write(SCRUB_PERIOD, period)
    for request in traffic(env.rng, env.config, count):
        env.send(request)
    await env.drain()


@cocotb.test()
async def test_random_traffic(dut):
    """Reads, full and partial writes over every bank, runs on one word, request gaps and response
    backpressure, with the scrubber reading every few cycles. Every response and the stored data
    against the model."""
    env = EdacEnv(dut, seed=101, watchdog=400_000)
    await env.start()
    await env.write(CTRL, CTRL_SCRUB_EN | CTRL_WB_EN)
    phases = [(4000, 1.0, 0.0, 7), (3000, 0.5, 0.3, 3), (3000, 0.2, 0.0, 1), (3000, 0.9, 0.6, 64),
              (4000, 1.0, 0.0, 1)]
    for count, rsp_ready, req_gap, period in phases:
        await random_phase(env, count, rsp_ready, req_gap, period)
        env.log.info("phase of %d requests: rsp_ready %.1f, gap %.1f, scrub period %d, latency %s",
                     count, rsp_ready, req_gap, period, env.latency_stats(env.expects[-count:]))
    await env.finish()
    env.check_memory()


@cocotb.test()
async def test_random_one_bank_and_hot_words(dut):
    """Traffic confined to one bank, then to four words, where partial writes meet reads and
    writes of the same word back to back."""
    env = EdacEnv(dut, seed=102, watchdog=120_000)
    await env.start()
    rng = env.rng
    config = env.config
    await env.write(SCRUB_PERIOD, 2)
    env.backpressure(rsp_ready=0.8, req_gap=0.1)
    bank = rng.randrange(config.banks)
    for _ in range(2000):
        addr = config.address(bank, rng.randrange(config.bank_words))
        env.send(random_request(rng, config, addr=addr))
    await env.drain()
    hot = [config.address(rng.randrange(config.banks), rng.randrange(config.bank_words)) for _ in range(4)]
    for _ in range(3000):
        env.send(random_request(rng, config, addr=rng.choice(hot), reads=0.4, partials=0.4))
    await env.drain()
    for addr in hot:
        env.send(Request(False, addr))
    await env.finish()
    env.check_memory()
