import cocotb

from dn_env import DnEnv, payload
from dn_model import EEP, EOP, EVICTIONS, IRQ_ENABLE, IRQ_MASK, SEQ_MODULO, TWINS, tag_chars

SKEWS = (0, 1, 2, 5, 30, 120)
EXTRA_FIRSTS = 6  # first copies beyond the filter's entries
MIXED_BATCHES = 12


@cocotb.test()
async def test_receive(dut):
    """Firsts, twins, bad and cut copies on both networks at the default build, checked against the model."""
    env = DnEnv(dut, seed=811, watchdog=60_000)
    await env.start()
    rng = env.rng
    node = env.model.node_addr
    buffer = env.config.buf_chars
    entries = env.config.filter_entries
    expect = {"delivered": 0, "twins": 0, "bad": 0, "cut": 0}
    await env.write(IRQ_ENABLE, IRQ_MASK)

    # FILTER FULL
    # From an empty filter, first copies beyond its entries evict the oldest, whose twins then
    # come through again. Twins of the rest are dropped and free their entries first.
    remote = env.node(80)
    count = entries + EXTRA_FIRSTS
    firsts = [remote.packet(payload(rng, 0, 6), nets=(index % 2,))[index % 2] for index in range(count)]
    await env.drain(quiet=8)
    assert env.model.reg("EVICTIONS") == EXTRA_FIRSTS, env.model.reg("EVICTIONS")
    evicted = [item for item in firsts if not env.model.filter.holds(item.copy.tag)]
    kept = [item for item in firsts if env.model.filter.holds(item.copy.tag)]
    assert len(evicted) == EXTRA_FIRSTS and env.model.filter.used == entries
    for item in kept + evicted:
        env.inject(1 - item.copy.net, item.chars)
    await env.drain(quiet=8)
    expect["delivered"] += count + EXTRA_FIRSTS
    expect["twins"] += len(kept)
    await env.check_irq()
    await env.read(EVICTIONS)

    # TWINS AT SKEWS
    env.backpressure(host_rx=0.7, net_gap=0.2)
    nodes = [env.node(source) for source in (40, 77, 254)]
    for skew in SKEWS:
        for first in (0, 1):
            delays = [0, 0]
            delays[1 - first] = skew
            rng.choice(nodes).packet(payload(rng, 0, 40), skew=delays)
        await env.drain()
    expect["delivered"] += 2 * len(SKEWS)
    expect["twins"] += 2 * len(SKEWS)

    # BAD AND CUT COPIES
    # Each one comes with a good single copy of another packet on the other network.
    bad = [
        [EOP], [node, EOP], [node, 40, 0, EOP],
        [node + 1, 40, 0, 1, EOP], [node - 1, 40, 0, 2, 7, EOP],
        [node, 31, 0, 3, EOP], [node, 255, 0, 4, EOP], [node, 0, 0, 5, EOP],
        [*tag_chars(node, 40, 6), *payload(rng, buffer - 3, buffer - 3), EOP],
    ]
    cut = [[node, 40, 0, 8, 1, 2, EEP], [EEP], [node, EEP]]
    # an end marker with bit 0 clear is an EOP
    good = [[*tag_chars(node, 40, 10), *payload(rng, 0, 3), 0x1FE]]
    for index, chars in enumerate(bad + cut + good):
        env.inject(index % 2, chars)
        env.inject(1 - index % 2, [*tag_chars(node, 41, index), *payload(rng, 0, 20), EOP], delay=5)
    await env.drain()
    expect["bad"] += len(bad)
    expect["cut"] += len(cut)
    expect["delivered"] += len(bad) + len(cut) + 2 * len(good)
    await env.check_irq()

    # A copy of exactly BufChars data characters is delivered whole.
    env.inject(1, [*tag_chars(node, 42, 0), *payload(rng, buffer - 4, buffer - 4), EOP])
    await env.drain()
    expect["delivered"] += 1

    # FIRST COPY CUT
    # by EEP or by a link loss, with and without an error pulse, its twin delivered whole
    for trial in range(6):
        net = trial % 2
        chars = [*tag_chars(node, 70, trial), *payload(rng, 20, 60), EOP]
        if trial < 2:
            env.inject(net, [*chars[:rng.randint(1, len(chars) - 2)], EEP])
        else:
            env.inject(net, chars, cut_after=rng.randint(1, len(chars) - 2), cut_err=trial % 4 < 2)
        env.inject(1 - net, chars, delay=rng.randint(2, 30))
        await env.drain()
        assert env.delivered[-1][0] == chars, env.delivered[-1]
    expect["delivered"] += 6
    expect["cut"] += 6

    # SEQUENCE WRAP
    remote = env.node(90, sequence=65530)
    for _ in range(12):
        remote.packet(payload(rng, 0, 10), skew=[rng.randint(0, 20), rng.randint(0, 20)])
    await env.drain()
    tags = [chars[2] << 8 | chars[3] for chars, *_ in env.delivered[-12:]]
    assert sorted(tags) == sorted([*range(65530, 65536), *range(6)]), tags
    expect["delivered"] += 12
    expect["twins"] += 12

    # a counter cleared between phases
    await env.write(TWINS, 0)
    expect["twins"] = 0

    # MIXED TRAFFIC
    # Packets from four nodes come in batches of eight, so that fewer than FilterEntries packets
    # are committed between the two copies of one packet.
    env.backpressure(host_rx=0.8, net_gap=0.1)
    nodes = [env.node(source, sequence=rng.randrange(SEQ_MODULO)) for source in (50, 123, 200, 251)]
    for _ in range(MIXED_BATCHES):
        for _ in range(8):
            source = rng.choice(nodes)
            body = payload(rng, 0, 80)
            kind = rng.choices(("twins", "single", "cut first", "bad"), weights=(6, 1, 1, 1))[0]
            if kind == "twins":
                source.packet(body, skew=[rng.randint(0, 60), rng.randint(0, 60)])
                expect["twins"] += 1
            elif kind == "single":
                source.packet(body, nets=(rng.randrange(2),), skew=rng.randint(0, 60))
            elif kind == "cut first":
                net = rng.randrange(2)
                chars = [*source.tag(), *body, EOP]
                source.sequence = (source.sequence + 1) % SEQ_MODULO
                env.inject(net, [*chars[:rng.randint(1, len(chars) - 1)], EEP], delay=rng.randint(0, 30))
                env.inject(1 - net, chars, delay=rng.randint(40, 90))
                expect["cut"] += 1
            else:
                net = rng.randrange(2)
                env.inject(net, [*source.tag(dest=node ^ 1), *body, EOP], delay=rng.randint(0, 60))
                source.packet(payload(rng, 0, 80), skew=[rng.randint(0, 60), rng.randint(0, 60)])
                expect["bad"] += 1
                expect["twins"] += 1
            expect["delivered"] += 1
        await env.drain()
    await env.check_irq()

    # COMMIT DEPTH
    # With the host stopped, a network takes no copy beyond CommitDepth committed packets.
    env.backpressure(host_rx=1.0, net_gap=0.0)
    depth = env.config.commit_depth
    remote = env.node(100)
    for net in (0, 1):
        env.host_sink.hold = True
        for _ in range(depth + 2):
            remote.packet(payload(rng, 0, 10), nets=(net,))
        await env.cycles(300)
        assert len(env.model.pending[net]) == depth, env.model.pending[net]
        assert env.sources[net].busy, "the network never saw the commit depth"
        env.host_sink.hold = False
        await env.drain()
    expect["delivered"] += 2 * (depth + 2)

    await env.finish()
    await env.check_irq()
    counts = {"delivered": env.model.reg("DELIVERED"), "twins": env.model.reg("TWINS"),
              "bad": env.model.reg("BAD_A") + env.model.reg("BAD_B"),
              "cut": env.model.reg("CUT_A") + env.model.reg("CUT_B")}
    env.log.info("counters %s, expected %s, cycle %d", counts, expect, env.cycle)
    assert counts == expect, (counts, expect)
    assert len(env.delivered) == expect["delivered"], len(env.delivered)
