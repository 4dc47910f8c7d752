import cocotb

from dn_env import DnEnv, payload
from dn_model import EOP

SMALL = 3  # largest filter these tests are written for


async def small_filter(dut, seed):
    env = DnEnv(dut, seed=seed, watchdog=60000)
    entries = env.config.filter_entries
    assert entries <= SMALL, f"FilterEntries is {entries}: run this module through make test-dn-small"
    await env.start()
    return env


@cocotb.test()
async def test_commit_rule(dut):
    """Fewer than FilterEntries commits between twins: the twin is dropped. FilterEntries commits: the
    ring has come round to the first copy's entry, EVICTIONS counts it and the packet is delivered
    twice, as the integrator rule warns."""
    env = await small_filter(dut, 1001)
    entries = env.config.filter_entries
    remote = env.node(0x70)
    others = env.node(0x71)

    for between in (entries - 1, entries, entries - 1, entries):
        first = remote.packet([0xAA, between], nets=(0,))[0]
        await env.drain(quiet=8)
        evictions = env.model.reg("EVICTIONS")
        for _ in range(between):
            others.packet([1, 2], skew=(0, 3))
            await env.drain(quiet=8)
        twin = env.inject(1, first.chars)
        await env.drain(quiet=8)
        env.log.info("%d commits between: twin %s, EVICTIONS +%d", between, twin.copy.outcome,
                     env.model.reg("EVICTIONS") - evictions)
        if between < entries:
            assert twin.copy.outcome == "twin" and env.times_delivered(first.chars) == 1
        else:
            assert twin.copy.outcome == "commit" and env.times_delivered(first.chars) == 2
            assert env.model.reg("EVICTIONS") == evictions + 1
    await env.finish()


@cocotb.test()
async def test_eviction_during_compare(dut):
    """The first copy of Y evicts X's entry while X's twin is compared. The twin's EOP is swept from
    one cycle before Y's EOP to two after: taken after Y's, the twin finds the entry replaced and
    is committed again, and Y's own twin is dropped. Taken before or with it (B not served last),
    the twin is dropped and Y takes the freed entry."""
    env = await small_filter(dut, 1002)
    entries = env.config.filter_entries
    remote = env.node(0x72)
    orphans = env.node(0x73)
    outcomes = {}

    for offset in (-1, 0, 1, 2, 1):
        x = remote.packet([offset & 0xFF], nets=(0,))[0]
        await env.drain(quiet=8)
        # orphans on A fill the ring, so the pointer is back on X's entry and A was served last
        for _ in range(entries - 1):
            orphans.packet([], nets=(0,))
            await env.drain(quiet=8)
        y_chars = [*remote.tag(), 0x55, EOP]
        remote.sequence += 1
        eop = env.cycle + 40
        y = env.copy_at(0, y_chars, eop)
        twin = env.copy_at(1, x.chars, eop + offset)
        await env.drain(quiet=8)
        assert (y.end_cycle, twin.end_cycle) == (eop, eop + offset), "a copy was held back"
        evictions = env.model.reg("EVICTIONS")
        y_twin = env.inject(1, y_chars)
        await env.drain(quiet=8)
        outcomes[offset] = (twin.copy.outcome, y.copy.outcome, y_twin.copy.outcome)
        env.log.info("X's twin %+d cycles from Y's EOP: twin %s, Y %s, Y's twin %s", offset, *outcomes[offset])
        assert y_twin.copy.outcome == "twin" and env.model.reg("EVICTIONS") == evictions
        if offset > 0:
            assert twin.copy.outcome == "commit" and env.times_delivered(x.chars) == 2
        else:
            assert twin.copy.outcome == "twin" and env.times_delivered(x.chars) == 1
    await env.finish()


@cocotb.test()
async def test_full_filter_no_wait(dut):
    """A full filter does not hold a check: a packet on both networks behind FilterEntries orphans is
    committed at once with one eviction, and net_rx_ready_o of each network rises after each EOP
    in the same cycle as with an empty filter."""
    env = await small_filter(dut, 1003)
    entries = env.config.filter_entries
    remote = env.node(0x74)
    orphans = env.node(0x75)
    rises = {}

    for case in ("empty", "full", "full again"):
        if case != "empty":
            for _ in range(entries):
                orphans.packet([3], nets=(0,))
                await env.drain(quiet=8)
            assert env.model.filter.used == entries
        evictions = env.model.reg("EVICTIONS")
        eop = env.cycle + 40
        items = [env.copy_at(net, [*remote.tag(), 7, EOP], eop + 3 * net) for net in (0, 1)]
        remote.sequence += 1
        seen = {net: [] for net in (0, 1)}

        def sample(net, start):
            seen[net].append((env.cycle - start, env._read("net_rx_ready") >> net & 1))

        for net in (0, 1):
            start = eop + 3 * net
            for cycle in range(start + 1, start + 7):
                env.at(cycle, lambda net=net, start=start: sample(net, start))
        await env.drain(quiet=8)
        assert [item.end_cycle for item in items] == [eop, eop + 3], "a copy was held back"
        rises[case] = [next((after for after, ready in seen[net] if ready), None) for net in (0, 1)]
        env.log.info("%s filter: net_rx_ready high again %s cycles after the EOP on A and B, EVICTIONS +%d",
                     case, rises[case], env.model.reg("EVICTIONS") - evictions)
        assert [item.copy.outcome for item in items] == ["commit", "twin"]
        assert env.model.reg("EVICTIONS") == evictions + (case != "empty")
        assert all(not ready for net in (0, 1) for after, ready in seen[net][:1]), seen
    # ready is registered, so it rises in the cycle after the verdict at the earliest
    assert None not in rises["empty"] and max(rises["empty"]) <= 3, rises
    assert rises["full"] == rises["empty"] == rises["full again"], rises
    await env.finish()


@cocotb.test()
async def test_random_small(dut):
    """Random twins from several nodes with skew and backpressure, the small filter evicting often:
    every verdict, delivery and counter as the model has it."""
    env = await small_filter(dut, 1004)
    rng = env.rng
    env.backpressure(host_rx=0.8, net_gap=0.1)
    nodes = [env.node(source) for source in rng.sample(range(33, 255), 3)]
    due = 0
    for _ in range(200):
        due += rng.randint(2, 20)
        nets = rng.choice([(0, 1)] * 6 + [(0,), (1,)])
        rng.choice(nodes).packet(payload(rng, 0, 24), nets=nets, skew=[due + rng.randint(0, 60) for _ in (0, 1)])
    await env.drain()
    stats = await env.finish()
    env.log.info("%s, TWINS %d, EVICTIONS %d, DELIVERED %d", stats, env.model.reg("TWINS"), env.model.reg("EVICTIONS"),
                 env.model.reg("DELIVERED"))
    assert env.model.reg("EVICTIONS") >= 10, "the filter evicted too little to matter"
