import os

import cocotb

from dn_env import DnEnv, payload
from dn_model import ABANDONED, AGE_PERIOD, CTRL, EEP, EOP, TIMEOUT_LIMIT, TIMEOUT_PRESCALE, TX_DISCARDED

HOST_RATE = 0.8
SOAK = int(os.environ.get("DN_SOAK", "1"))  # more packets in every test, for longer runs by hand


async def random_traffic(env, packets, remotes=3, longest=120, spacing=60, invalid=0.03, away=0.2, eep=True,
                         finish=True):
    """Host packets to this node and to others, and packets of remote nodes with random skew."""
    rng = env.rng
    node = env.model.node_addr
    nodes = [env.node(source) for source in rng.sample(range(33, 255), remotes)]
    await env.quiet_end()
    due = 0
    for _ in range(packets * SOAK):
        kind = rng.random()
        if kind < invalid:
            first = rng.choice([0, 5, 31, 255, EOP, EEP])
            env.send([first] if first >= 0x100 else [first, *payload(rng, 0, 10), EOP], delay=rng.randint(0, spacing))
        elif kind < 0.5:
            dest = node if rng.random() > away else rng.choice([n for n in range(32, 255) if n != node])
            end = rng.choice([EOP] * 15 + [EEP]) if eep else EOP
            env.send([dest, *payload(rng, 0, longest), end], delay=rng.randint(0, spacing))
        else:
            due += rng.randint(0, 2 * spacing)
            skew = [due + rng.randint(0, 40), due + rng.randint(0, 40)]
            nets = rng.choice([(0, 1)] * 8 + [(0,), (1,)])
            rng.choice(nodes).packet(payload(rng, 0, longest), nets=nets, skew=skew)
    if not finish:
        await env.drain()
        return None
    return await env.finish()


@cocotb.test()
async def test_random_clean(dut):
    """Random traffic with backpressure everywhere and reordering in the networks, nothing lost."""
    env = DnEnv(dut, seed=501, watchdog=60000 * SOAK, latency=(8, 48))
    await env.start()
    env.backpressure(host_rx=HOST_RATE, net_tx=0.8, host_gap=0.2, net_gap=0.1)
    stats = await random_traffic(env, 120)
    env.log.info("%s, TWINS %d, DELIVERED %d", stats, env.model.reg("TWINS"), env.model.reg("DELIVERED"))
    assert env.model.reg("DELIVERED") > 60


@cocotb.test()
async def test_random_lossy(dut):
    """Copies lost and cut in the networks: every packet with one good copy is delivered once."""
    env = DnEnv(dut, seed=502, watchdog=60000 * SOAK, latency=(8, 48))
    await env.start()
    env.backpressure(host_rx=HOST_RATE, net_tx=0.9, host_gap=0.1, net_gap=0.05)
    for network in env.networks:
        network.loss = 0.08
        network.cut = 0.08
    stats = await random_traffic(env, 120)
    env.log.info("%s, lost %s, CUT %d/%d", stats, [len(n.lost) for n in env.networks],
                 env.model.reg("CUT_A"), env.model.reg("CUT_B"))
    assert env.model.reg("CUT_A") + env.model.reg("CUT_B") > 0


@cocotb.test()
async def test_random_link_drops(dut):
    """Link losses and error pulses while copies go out and come in."""
    env = DnEnv(dut, seed=503, watchdog=80000 * SOAK, latency=(8, 48))
    await env.start()
    env.tx.strict = False
    env.backpressure(host_rx=HOST_RATE, net_tx=0.8, host_gap=0.1, net_gap=0.05)
    for network in env.networks:
        network.link_drop = 0.15
    stats = await random_traffic(env, 120)
    env.log.info("%s, link losses %s", stats, [link.losses for link in env.links])
    assert all(link.losses for link in env.links)


@cocotb.test()
async def test_random_churn(dut):
    """Random traffic while CTRL changes, links drop and the interface is reset twice."""
    env = DnEnv(dut, seed=504, watchdog=120000 * SOAK, latency=(8, 40))
    await env.start()
    env.tx.strict = False
    rng = env.rng
    env.backpressure(host_rx=HOST_RATE, net_tx=0.8, host_gap=0.1, net_gap=0.05)
    for network in env.networks:
        network.link_drop = 0.05
    for turn in range(3):
        traffic = cocotb.start_soon(random_traffic(env, 60))
        for _ in range(6):
            await env.cycles(rng.randint(200, 500))
            await env.write(CTRL, rng.choice([1, 2, 3, 3]))
        await env.write(CTRL, 3)
        await traffic
        if turn < 2:
            await env.reset(rng.randint(2, 6))
    env.log.info("DELIVERED %d, TWINS %d, link losses %s", env.model.reg("DELIVERED"), env.model.reg("TWINS"),
                 [link.losses for link in env.links])


@cocotb.test()
async def test_random_stuck(dut):
    """Random traffic while each network's codec stops taking for long spells, with a short timeout:
    every abandon shows as one copy ending in EEP, every header dropped while no network served is
    counted and uses no sequence number, and every packet with a whole copy reaches the host once."""
    env = DnEnv(dut, seed=505, watchdog=120000 * SOAK, latency=(8, 40))
    await env.start()
    rng = env.rng
    env.tx.strict = False
    env.tx.allow_abandon = {0, 1}
    await env.write(TIMEOUT_PRESCALE, 16)
    await env.write(TIMEOUT_LIMIT, 4)
    env.backpressure(host_rx=HOST_RATE, host_gap=0.1, net_gap=0.05)

    # spells without ready on each network, sometimes on both at once
    spells = {0: [], 1: []}
    cycle = 900
    while cycle < 9000:
        cycle += rng.randint(150, 500)
        for net in rng.choice([(0,), (1,), (0, 1)]):
            spells[net].append((cycle, cycle + rng.randint(80, 300)))
    for net, sink in enumerate(env.sinks):
        sink.ready_fn = lambda now, spans=spells[net], sink=sink: (
            not any(start <= now < end for start, end in spans) and sink.rng.random() < 0.9)

    # A copy abandoned while only the host's EEP was left for it looks whole, so host packets end
    # with EOP here.
    await random_traffic(env, 110, spacing=80, invalid=0.0, eep=False, finish=False)
    # what a spell still held back comes out before the counts are taken
    for sink in env.sinks:
        sink.ready_fn = None
    await env.drain()

    # The timeout's outcomes as the codecs saw them. A copy abandoned before its sequence
    # number left names no packet, so the packets sent are known only within that many.
    for net in (0, 1):
        env.model.count(ABANDONED[net], env.tx.abandoned[net])
    sequences = sorted(item.sequence for item in env.tx.resolved)
    unnamed = sequences[-1] + 1 - len(sequences)
    assert unnamed <= env.tx.short_abandoned, (f"{unnamed} sequence numbers used by packets never seen, "
                                               f"{env.tx.short_abandoned} copies abandoned before theirs")
    discarded = await env.read(TX_DISCARDED, check=False)
    sent = env.tx.valid_taken - discarded
    env.log.info("%d valid host packets, %d discarded, sequence numbers up to %d, %d copies abandoned unnamed",
                 env.tx.valid_taken, discarded, sequences[-1], env.tx.short_abandoned)
    assert sequences[-1] + 1 <= sent <= sequences[-1] + 1 + env.tx.short_abandoned, \
        f"{sent} packets sent by TX_DISCARDED, sequence numbers show {sequences[-1] + 1}"
    env.model.count(TX_DISCARDED, discarded)
    dropped = discarded
    await env.finish()
    env.log.info("spells %s, abandoned %s, dropped while waiting %d, DELIVERED %d",
                 [len(spells[net]) for net in (0, 1)], env.tx.abandoned, dropped, env.model.reg("DELIVERED"))
    assert sum(env.tx.abandoned.values()) > 0, "the spells caused no timeout"


@cocotb.test()
async def test_random_aging(dut):
    """Twins skewed by up to three short aging periods, so that many verdicts fall within a few cycles
    of the step that frees or ages their entry: every verdict, delivery and counter as the model
    times it, AGE_PERIOD changing on the way."""
    env = DnEnv(dut, seed=506, watchdog=60000 * SOAK, latency=(8, 48))
    await env.start()
    rng = env.rng
    env.backpressure(host_rx=0.9, net_tx=0.9, host_gap=0.1, net_gap=0.05)
    nodes = [env.node(source) for source in rng.sample(range(33, 255), 4)]
    await env.quiet_end()

    for turn in range(6):
        period = rng.choice([1, 1, 2, 3]) * env.config.age_tick_cycles
        await env.write(AGE_PERIOD, period // env.config.age_tick_cycles)
        due = 0
        for _ in range(60 * SOAK):
            due += rng.randint(2, 12)
            if rng.random() < 0.2:
                env.send([env.model.node_addr, *payload(rng, 0, 20), EOP], delay=rng.randint(0, 8))
                continue
            skew = [due, due + rng.randint(0, 5 * period // 2)]
            rng.shuffle(skew)
            nets = rng.choice([(0, 1)] * 8 + [(0,), (1,)])
            rng.choice(nodes).packet(payload(rng, 0, 16), nets=nets, skew=skew)
        await env.drain()
        env.log.info("turn %d: AGE_PERIOD %d cycles, %d verdicts near a step, %d turned by it", turn, period,
                     env.model.near_step, env.model.turned)

    # the counters are read between aging steps, which needs a longer period
    await env.write(AGE_PERIOD, 4)
    await env.cycles(4 * period)
    stats = await env.finish()
    env.log.info("%s, TWINS %d, EXPIRIES %d, EVICTIONS %d", stats, env.model.reg("TWINS"), env.model.reg("EXPIRIES"),
                 env.model.reg("EVICTIONS"))
    assert env.model.turned >= 5, f"only {env.model.turned} verdicts were decided by an aging step close by"
