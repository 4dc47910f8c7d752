import cocotb

from dn_agents import SourceItem
from dn_env import DnEnv, payload
from dn_model import AGE_PERIOD, EEP, EOP, NODE_ADDR, TIMEOUT_LIMIT, tag_chars

COMMIT_LATENCY = 4  # EOP of a committed copy to its first character at the host


@cocotb.test()
async def test_bad_copies(dut):
    """Short, too long, wrong destination, bad source, EEP and link loss, each with its counter."""
    env = DnEnv(dut, seed=201, watchdog=30000)
    await env.start()
    rng = env.rng
    node = env.model.node_addr
    buffer = env.config.buf_chars
    env.backpressure(host_rx=0.8, net_gap=0.1)

    copies = [
        [EOP], [node, EOP], [node, 40, 0, EOP],
        [node + 1, 40, 0, 1, EOP], [node - 1, 40, 0, 2, 7, EOP],
        [node, 31, 0, 3, EOP], [node, 255, 0, 4, EOP], [node, 0, 0, 5, EOP],
        [*tag_chars(node, 40, 6), *payload(rng, buffer - 3, buffer - 3), EOP],
        [*tag_chars(node, 40, 7), *payload(rng, buffer + 50, buffer + 50), EOP],
        [node, 40, 0, 8, 1, 2, EEP], [EEP], [node, EEP],
        [*tag_chars(node, 40, 9), *payload(rng, buffer - 4, buffer - 4), EOP],
        [*tag_chars(node, 40, 10), *payload(rng, 0, 3), 0x1FE],
    ]
    for index, chars in enumerate(copies):
        env.inject(index % 2, chars)
        env.inject(1 - index % 2, [*tag_chars(node, 41, index), 1, 2, 3, EOP], delay=5)
    await env.drain()

    # link losses: inside a copy, and with nothing taken yet
    for net in (0, 1):
        env.inject(net, [*tag_chars(node, 42, net), *range(30), EOP], cut_after=12)
        await env.drain()
        env.inject(net, [*tag_chars(node, 42, 10 + net), *range(3), EOP], cut_after=3, cut_err=False)
        await env.drain()
    await env.finish()
    outcomes = [copy.outcome for copy in env.copies_in]
    env.log.info("outcomes: %s", outcomes)
    assert env.model.reg("BAD_A") + env.model.reg("BAD_B") == 10
    assert env.model.reg("CUT_A") + env.model.reg("CUT_B") == 7


@cocotb.test()
async def test_buffer_limits(dut):
    """A copy of exactly BufChars is delivered whole; one more character makes it bad and taken at full rate."""
    env = DnEnv(dut, seed=202, watchdog=30000)
    await env.start()
    rng = env.rng
    node = env.model.node_addr
    buffer = env.config.buf_chars

    for net in (0, 1):
        whole = env.inject(net, [*tag_chars(node, 50, net), *payload(rng, buffer - 4, buffer - 4), EOP])
        await env.drain()
        assert whole.copy.outcome == "commit"
        before = env.rx_stall[net]
        long = env.inject(net, [*tag_chars(node, 50, 10 + net), *payload(rng, buffer * 2, buffer * 2), EOP])
        await env.drain()
        stalls = env.rx_stall[net] - before
        assert long.copy.outcome == "bad"
        env.log.info("net %d: a copy of %d characters was taken with %d stall cycles", net, len(long.chars), stalls)
        assert stalls <= 4, f"a bad copy must be taken at one character a cycle: {stalls} stall cycles"
    await env.finish()


@cocotb.test()
async def test_twins_either_order(dut):
    """Twins with A first and with B first, at several skews; each packet reaches the host once."""
    env = DnEnv(dut, seed=203, watchdog=30000)
    await env.start()
    rng = env.rng
    env.backpressure(host_rx=0.7, net_gap=0.2)
    nodes = [env.node(source) for source in (40, 77, 254)]

    for skew in (0, 1, 2, 5, 30, 120):
        for first in (0, 1):
            delays = [0, 0]
            delays[1 - first] = skew
            node = rng.choice(nodes)
            node.packet(payload(rng, 0, 40), skew=delays)
        await env.drain()
    await env.finish()
    assert env.model.reg("TWINS") == 12
    assert env.model.reg("DELIVERED") == 12


@cocotb.test()
async def test_twin_eop_same_and_adjacent_cycles(dut):
    """EOPs of twins in the same and in adjacent cycles; same-cycle ties go to the receiver not served last."""
    env = DnEnv(dut, seed=204, watchdog=30000)
    await env.start()
    node = env.model.node_addr
    seen = {"same": 0, "adjacent": 0}

    for trial in range(12):
        await env.drain()
        # The copies carry one tag and different bodies, so the host shows which was committed.
        serve = trial % 2
        env.inject(serve, [*tag_chars(node, 60, 1000 + trial), 9, EOP])
        await env.drain()
        # B's copy starts with A's, or from trial 6 on one cycle before, with or after it
        offset = trial % 3 - 1 if trial >= 6 else 0
        items = [env.inject(net, [*tag_chars(node, 60, trial), net, 1, 2, 3, EOP], delay=6 + offset * net)
                 for net in (0, 1)]
        await env.drain()
        ends = [item.end_cycle for item in items]
        distance = abs(ends[0] - ends[1])
        kind = "same" if distance == 0 else "adjacent" if distance == 1 else "apart"
        seen[kind] = seen.get(kind, 0) + 1
        winner = env.delivered[-1][0][4]
        env.log.info("trial %d: EOPs in cycles %s (%s), network %s committed", trial, ends, kind, "AB"[winner])
    await env.finish()
    assert seen["same"] >= 4 and seen["adjacent"] >= 2, seen


@cocotb.test()
async def test_long_overlapping_copies(dut):
    """Copies of 300 bytes and more a few cycles apart, each receiver taking one while the last waits
    for the host, timeout off (DN-1)."""
    env = DnEnv(dut, seed=205, watchdog=60000)
    await env.start()
    rng = env.rng
    await env.write(TIMEOUT_LIMIT, 0)
    nodes = [env.node(source) for source in (40, 90)]
    env.backpressure(host_rx=0.97, net_gap=0.02)

    # Packets follow each other a little slower than the host reads, so that twins stay well
    # inside one aging period of the test build (256 cycles) while the buffers overlap them.
    due = 0
    for _ in range(12):
        length = rng.randint(300, 700)
        rng.choice(nodes).packet(payload(rng, length, length), skew=[due + rng.randint(0, 6), due + rng.randint(0, 6)])
        due += int(length * 1.1) + 30
    await env.quiet_end()

    # loopback copies as well, the host sending while it receives
    node = env.model.node_addr
    for _ in range(6):
        env.send([node, *payload(rng, 300, 600), EOP])
    await env.finish()
    assert env.model.reg("DELIVERED") == 18
    assert env.model.reg("TWINS") == 18


@cocotb.test()
async def test_cut_first_copy(dut):
    """First copy cut by EEP or link loss, its twin delivered whole."""
    env = DnEnv(dut, seed=206, watchdog=30000)
    await env.start()
    rng = env.rng
    node = env.model.node_addr

    for trial in range(8):
        net = trial % 2
        body = payload(rng, 20, 60)
        chars = [*tag_chars(node, 70, trial), *body, EOP]
        if trial < 4:
            env.inject(net, [*chars[:rng.randint(1, len(chars) - 2)], EEP])
        else:
            env.inject(net, chars, cut_after=rng.randint(1, len(chars) - 2), cut_err=trial % 4 < 2)
        env.inject(1 - net, chars, delay=rng.randint(2, 30))
        await env.drain()
        assert env.delivered[-1][0] == chars, env.delivered[-1]
    await env.finish()
    assert env.model.reg("DELIVERED") == 8 and env.model.reg("TWINS") == 0
    assert env.model.reg("CUT_A") + env.model.reg("CUT_B") == 8


@cocotb.test()
async def test_node_address(dut):
    """NODE_ADDR moves the destination check; the source byte of sent copies follows it."""
    env = DnEnv(dut, seed=207, watchdog=30000)
    await env.start()
    remote = env.node(45)
    await env.write(NODE_ADDR, 99)
    remote.packet([1, 2], skew=[0, 3])
    env.inject(0, [*tag_chars(32, 45, 500), EOP])
    await env.quiet_end()
    env.send([99, 5, 6, EOP])
    env.send([32, 7, EOP])
    await env.finish()
    assert env.model.reg("BAD_A") == 1
    assert env.model.reg("DELIVERED") == 2


@cocotb.test()
async def test_filter_full_and_eviction(dut):
    """More first copies than entries inside one aging period: the oldest are evicted, their twins come through."""
    env = DnEnv(dut, seed=208, watchdog=40000)
    await env.start()
    entries = env.config.filter_entries
    remote = env.node(80)
    extra = 6

    # First copies of distinct packets on both networks, fast enough to fill the filter
    # well inside one aging period.
    await env.until(lambda: env.cycles_to_age_step() > 200, step=1)
    count = entries + extra
    items = [remote.packet([], nets=(index % 2,))[index % 2] for index in range(count)]
    await env.drain(quiet=8)
    assert env.model.reg("EVICTIONS") == extra, env.model.reg("EVICTIONS")
    assert env.model.filter.used == entries
    evicted = [item for item in items if not env.model.filter.holds(item.copy.tag)]
    kept = [item for item in items if env.model.filter.holds(item.copy.tag)]

    # twins of the kept ones are dropped, those of the evicted ones come through again
    for index, item in enumerate(kept + evicted):
        env.inject(1 - item.copy.net, item.chars)
    await env.drain(quiet=8)
    await env.finish()
    assert env.model.reg("TWINS") == entries
    assert env.model.reg("DELIVERED") == entries + 2 * extra


@cocotb.test()
async def test_expiry(dut):
    """A tag lives between one and two aging periods: a twin inside one period is dropped, after two it passes."""
    env = DnEnv(dut, seed=209, watchdog=40000)
    await env.start()
    remote = env.node(81)
    await env.write(AGE_PERIOD, 4)
    period = 4 * env.config.age_tick_cycles

    for trial in range(4):
        await env.until(lambda: env.model.age_period == 4 and 20 < env.cycles_to_age_step() < period - 20, step=1)
        item = remote.packet([trial], nets=(0,))[0]
        env.log.info("trial %d: first copy sent, %d cycles to the next aging step", trial, env.cycles_to_age_step())
        await env.drain(quiet=4)
        wait = period - 40 if trial % 2 == 0 else 2 * period + 40
        await env.cycles(wait)
        await env.until(lambda: 12 < env.cycles_to_age_step(), step=1)
        env.inject(1, item.chars)
        await env.drain(quiet=4)
    await env.cycles(3 * period)
    await env.finish()
    env.log.info("TWINS %d, EXPIRIES %d, DELIVERED %d", env.model.reg("TWINS"), env.model.reg("EXPIRIES"),
                 env.model.reg("DELIVERED"))
    # the two late twins were committed again and expired in their turn
    assert env.model.reg("TWINS") == 2 and env.model.reg("EXPIRIES") == 4 and env.model.reg("DELIVERED") == 6


@cocotb.test()
async def test_sequence_wrap_receive(dut):
    """A remote source's sequence numbers wrap from 65,535 to 0; every packet arrives once (DN-2)."""
    env = DnEnv(dut, seed=210, watchdog=30000)
    await env.start()
    rng = env.rng
    remote = env.node(90, sequence=65530)
    env.backpressure(host_rx=0.8)
    for _ in range(12):
        remote.packet(payload(rng, 0, 10), skew=[rng.randint(0, 20), rng.randint(0, 20)])
    await env.finish()
    tags = [chars[2] << 8 | chars[3] for chars, *_ in env.delivered]
    assert sorted(tags) == sorted([*range(65530, 65536), *range(6)]), tags
    assert env.model.reg("TWINS") == 12


@cocotb.test()
async def test_receiver_reset_between_twins(dut):
    """A reset of the receiver after the first copy: its twin is delivered again, with its tag (DN-4)."""
    env = DnEnv(dut, seed=211, watchdog=30000)
    await env.start()
    remote = env.node(95)
    for trial in range(3):
        item = remote.packet([trial, 1, 2], nets=(trial % 2,))[trial % 2]
        await env.drain(quiet=8)
        count = len(env.delivered)
        await env.reset(2 + trial)
        env.inject(1 - trial % 2, item.chars, delay=trial)
        await env.drain(quiet=8)
        assert len(env.delivered) == count + 1 and env.delivered[-1][0] == item.chars
    await env.finish()


@cocotb.test()
async def test_host_backpressure(dut):
    """A host that stops taking holds back only the receive buffers, by commit depth and by buffer room."""
    env = DnEnv(dut, seed=212, watchdog=60000)
    await env.start()
    rng = env.rng
    remote = env.node(100)
    depth = env.config.commit_depth

    # Single copies, so that the long wait breaks no twin rule.
    for net in (0, 1):
        # COMMIT DEPTH
        env.host_sink.hold = True
        for _ in range(depth + 2):
            remote.packet(payload(rng, 0, 10), nets=(net,))
        await env.cycles(300)
        assert len(env.model.pending[net]) == depth, env.model.pending[net]
        assert env.sources[net].busy, "the network never saw the commit depth"
        await env.read(0x018)
        env.host_sink.hold = False
        await env.drain()

        # BUFFER ROOM
        env.host_sink.hold = True
        first = remote.packet(payload(rng, 600, 600), nets=(net,))[net]
        second = remote.packet(payload(rng, 600, 600), nets=(net,))[net]
        await env.cycles(1500)
        assert first.end_cycle is not None and second.end_cycle is None
        taken = len(second.cycles)
        env.log.info("net %d: with the host stopped, %d characters of the second copy were taken", net, taken)
        assert taken <= env.config.buf_chars - len(first.chars) + 4, taken
        env.host_sink.hold = False
        await env.drain()
    await env.finish()
    assert env.model.reg("DELIVERED") == 2 * (depth + 4)


@cocotb.test()
async def test_commit_latency(dut):
    """With the host idle, a committed packet's first character is at the host within 4 cycles of its EOP."""
    env = DnEnv(dut, seed=213, watchdog=30000)
    await env.start()
    rng = env.rng
    remote = env.node(110)
    worst = 0
    for trial in range(10):
        items = remote.packet(payload(rng, 0, 100), nets=(trial % 2,))
        await env.drain(quiet=8)
        item = items[trial % 2]
        chars, net, first_valid, eop_cycle = env.delivered[-1]
        latency = first_valid - item.end_cycle
        worst = max(worst, latency)
        gaps = [b - a for a, b in zip(env.host_sink.packets[-1][3], env.host_sink.packets[-1][3][1:])]
        assert all(gap == 1 for gap in gaps), f"host receive not one character a cycle: {gaps}"
    env.log.info("EOP to the first character at the host: %d cycles at most", worst)
    assert worst <= COMMIT_LATENCY, worst
    await env.finish()


@cocotb.test()
async def test_buffer_rounding(dut):
    """A copy takes its length rounded up to four characters of the buffer."""
    env = DnEnv(dut, seed=214, watchdog=30000)
    await env.start()
    rng = env.rng
    remote = env.node(120)
    buffer = env.config.buf_chars

    for net, first_length, room in ((0, buffer - 3, 0), (1, buffer - 3, 0), (0, buffer - 4, 4), (1, buffer - 6, 4)):
        env.host_sink.hold = True
        first = remote.packet(payload(rng, first_length - 4, first_length - 4), nets=(net,))[net]
        second = remote.packet(payload(rng, 20, 20), nets=(net,))[net]
        await env.until(lambda: first.end_cycle is not None, limit=2000)
        await env.cycles(100)
        taken = len(second.cycles)
        env.log.info("net %d: behind a copy of %d data characters, %d of the next were taken", net,
                     first_length, taken)
        assert taken == room, f"{taken} characters taken behind a copy of {first_length}, room for {room}"
        env.host_sink.hold = False
        await env.drain()
    await env.finish()


@cocotb.test()
async def test_node_address_at_destination_byte(dut):
    """NODE_ADDR is compared as it stood when the destination byte was taken."""
    env = DnEnv(dut, seed=215, watchdog=30000)
    await env.start()
    rng = env.rng
    remote = env.node(121)
    for trial, new in enumerate((33, 32, 77, 32)):
        item = remote.packet(payload(rng, 200, 200), nets=(trial % 2,))[trial % 2]
        await env.until(lambda: len(item.cycles) > 20, limit=500)
        await env.write(NODE_ADDR, new)
        await env.drain()
        assert item.copy.outcome == "commit", item.copy
    await env.finish()


@cocotb.test()
async def test_merge_alternation(dut):
    """Committed packets of both networks waiting: the first committed goes first, then the networks take turns."""
    env = DnEnv(dut, seed=216, watchdog=30000)
    await env.start()
    remote = env.node(122)
    for first in (0, 1, 0):
        env.host_sink.hold = True
        for net in (first, first, 1 - first, 1 - first):
            remote.packet([net] * 30, nets=(net,))
            await env.until(lambda: not env.sources[net].busy, limit=500)
            await env.cycles(4)
        count = len(env.delivered)
        env.host_sink.hold = False
        await env.drain()
        order = [net for _, net, _, _ in env.delivered[count:]]
        assert order == [first, 1 - first, first, 1 - first], order
    await env.finish()


@cocotb.test()
async def test_end_marker_in_error_pulse(dut):
    """An end marker taken in the cycle of a link-error pulse completes its copy; a data character taken
    then belongs to a copy that the loss cuts."""
    env = DnEnv(dut, seed=217, watchdog=30000)
    await env.start()
    remote = env.node(123)
    for trial in range(4):
        net = trial % 2
        items = remote.packet(list(range(10)), nets=(net,))
        item = items[net]
        eop = env.cycle + 1 + len(item.chars)
        # the pulse comes with the EOP, or with the last data character
        pulse = eop if trial < 2 else eop - 1
        env.drop_link(net, err=True, down=10, cycle=pulse, offer_in_pulse=True)
        await env.drain(quiet=16)
        taken = len(item.cycles)
        env.log.info("net %d: pulse in cycle %d, %d of %d characters taken, outcome %s", net, pulse, taken,
                     len(item.chars), item.copy.outcome)
        if trial < 2:
            assert item.end_cycle == pulse and item.copy.outcome == "commit", (item.cycles[-1:], item.copy)
        else:
            assert taken == len(item.chars) - 1 and item.copy.outcome == "cut", (taken, item.copy)
    await env.finish()
    assert env.model.reg("DELIVERED") == 2 and env.model.reg("CUT_A") == env.model.reg("CUT_B") == 1


@cocotb.test()
async def test_eviction_next_cycle(dut):
    """A check sees an entry replaced in the cycle before: the twin of an evicted tag judged one cycle
    after the eviction passes again, and one judged one cycle before it is dropped."""
    env = DnEnv(dut, seed=218, watchdog=40000)
    await env.start()
    entries = env.config.filter_entries
    remote = env.node(124)
    for order in ("twin after", "twin before"):
        # fill the ring from the pointer on, right after an aging step
        await env.until(lambda: env.cycles_to_age_step() > 240, step=1, limit=600)
        first = [remote.packet([index], nets=(0,))[0] for index in range(entries)]
        await env.drain(quiet=8)
        oldest = first[0].copy.tag
        assert env.model.filter.holds(oldest) and env.model.filter.used == entries
        newcomer = remote.packet([99], nets=(0,), skew=4)[0]
        twin = SourceItem(first[0].chars)
        eop = env.cycle + 1 + 4 + len(newcomer.chars)
        env.networks[1].schedule(twin, eop + (1 if order == "twin after" else -1) - len(twin.chars))
        await env.drain(quiet=8)
        assert twin.end_cycle - newcomer.end_cycle == (1 if order == "twin after" else -1), \
            (twin.end_cycle, newcomer.end_cycle)
        env.log.info("%s: twin %s, newcomer %s, EVICTIONS %d", order, twin.copy.outcome, newcomer.copy.outcome,
                     env.model.reg("EVICTIONS"))
        # let the ring empty by aging before the next round
        await env.cycles(3 * 16 * env.config.age_tick_cycles)
    await env.finish()


@cocotb.test()
async def test_bad_copy_without_room(dut):
    """A copy found bad at its destination or source byte is taken at one character a cycle although the
    buffer is full, and counted at its end, while the host reads nothing."""
    env = DnEnv(dut, seed=219, watchdog=30000)
    await env.start()
    rng = env.rng
    node = env.model.node_addr
    remote = env.node(125)
    buffer = env.config.buf_chars
    for trial, first_bytes in enumerate(([node + 1, 125], [node, 20], [node, 255], [node - 1, 31])):
        net = trial % 2
        env.host_sink.hold = True
        full = remote.packet(payload(rng, buffer - 8, buffer - 8), nets=(net,))[net]
        await env.until(lambda: full.end_cycle is not None, limit=2000)
        await env.cycles(8)
        bad = env.inject(net, [*first_bytes, 0, trial, *payload(rng, 200, 200), EOP])
        await env.cycles(len(bad.chars) + 40)
        assert bad.end_cycle is not None, (f"bad copy {first_bytes} on {'AB'[net]} held back with the host stopped: "
                                           f"{len(bad.cycles)} of {len(bad.chars)} characters taken, "
                                           f"{env.rx_stall[net]} cycles offered and not taken")
        steps = [b - a for a, b in zip(bad.cycles[2:], bad.cycles[3:])]
        env.log.info("net %d, bytes %s: taken in %d cycles, longest wait %d", net, first_bytes,
                     bad.end_cycle - bad.cycles[0], max(steps))
        assert max(steps) == 1, f"bad copy held back with the buffer full: waits {sorted(set(steps))}"
        assert bad.copy.outcome == "bad"
        env.host_sink.hold = False
        await env.drain()
    await env.finish()
    assert env.model.reg("BAD_A") == env.model.reg("BAD_B") == 2
