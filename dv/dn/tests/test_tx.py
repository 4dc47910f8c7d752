import cocotb

from dn_env import DnEnv, payload
from dn_model import (
    ABANDONED_A, AGE_PERIOD, CTRL, EEP, EOP, SENT_A, STATUS, TIMEOUT_LIMIT, TIMEOUT_PRESCALE,
)

HEADER_LATENCY = 3  # host header transfer to the header on each network


async def started(env):
    await env.start()
    await env.quiet_end()


@cocotb.test()
async def test_header_latency_and_rate(dut):
    """Header on both networks within 3 cycles, then one character a cycle on host and networks."""
    env = DnEnv(dut, seed=101, watchdog=8000)
    await started(env)
    rng = env.rng
    node = env.model.node_addr

    items = []
    for length in (0, 1, 5, 40, 200):
        await env.drain()
        before = [len(sink.copies) for sink in env.sinks]
        items.append(env.send([node, *payload(rng, length, length), EOP]))
        await env.drain()
        item = items[-1]
        for net, sink in enumerate(env.sinks):
            copy = sink.copies[before[net]]
            latency = copy.valid_cycles[0] - item.first_cycle
            assert 0 < latency <= HEADER_LATENCY, f"header on net {net} {latency} cycles after its transfer"
            gaps = [b - a for a, b in zip(copy.cycles, copy.cycles[1:])]
            assert all(gap == 1 for gap in gaps), f"net {net} copy not one character a cycle: {gaps}"
        # The tag holds the host for three cycles, wherever in the packet they fall.
        held = item.end_cycle - item.first_cycle - (len(item.chars) - 1)
        gaps = [b - a for a, b in zip(item.cycles, item.cycles[1:])]
        env.log.info("%d data bytes: host held %d cycles (gaps %s), header on the networks after %s cycles",
                     length, held, gaps[:8], [sink.copies[-1].valid_cycles[0] - item.first_cycle for sink in env.sinks])
        assert held <= 3, f"host held {held} cycles for the tag: gaps {gaps}"
    await env.finish()


@cocotb.test()
async def test_invalid_host_headers(dut):
    """First characters 0 to 31, 255 and end markers: dropped through the end marker, counted, no sequence used."""
    env = DnEnv(dut, seed=102, watchdog=8000)
    await started(env)
    rng = env.rng
    node = env.model.node_addr
    env.backpressure(net_tx=0.7, host_gap=0.2, host_rx=0.8)

    firsts = [0, 1, 17, 31, 255, EOP, EEP, 0x1FE, 0x1FF]
    for first in firsts:
        env.send([first] if first >= 0x100 else [first, *payload(rng, 0, 20), EOP])
        env.send([node, *payload(rng, 0, 20), EOP])
    stats = await env.finish()
    assert stats["resolved"] == len(firsts), stats
    assert env.model.reg("TX_DISCARDED") == len(firsts)
    assert env.model.sequence == len(firsts)
    assert not any(chars[0] != node for sink in env.sinks for chars in [c.chars for c in sink.copies])


@cocotb.test()
async def test_network_disabled(dut):
    """CTRL clears one network: copies go on the other alone, and both again after it is set."""
    env = DnEnv(dut, seed=103, watchdog=20000)
    await started(env)
    rng = env.rng
    node = env.model.node_addr
    env.backpressure(net_tx=0.8, host_rx=0.9)

    for ctrl in (0x1, 0x2, 0x3, 0x2, 0x3):
        await env.drain()
        await env.write(CTRL, ctrl)
        for _ in range(6):
            env.send([node, *payload(rng, 0, 30), EOP])
        await env.drain()
    await env.finish()
    assert env.model.reg("SENT_A") == 18 and env.model.reg("SENT_B") == 24
    # a copy on one network only leaves its tag in the filter until it expires
    assert env.model.reg("TWINS") == 12


@cocotb.test()
async def test_network_down(dut):
    """Link of one network down: packets go on the other, then on both when it returns."""
    env = DnEnv(dut, seed=104, watchdog=20000)
    await started(env)
    rng = env.rng
    node = env.model.node_addr
    env.backpressure(net_tx=0.8)

    for net in (0, 1):
        await env.drain()
        env.link_down(net)
        await env.cycles(4)
        for _ in range(5):
            env.send([node, *payload(rng, 0, 30), EOP])
        await env.drain()
        assert not env.model.link_up[net]
        await env.read(STATUS)
        env.link_restore(net)
        await env.cycles(4)
        for _ in range(3):
            env.send([node, *payload(rng, 0, 30), EOP])
        await env.drain()
    await env.finish()
    assert env.model.reg("SENT_A") == 11 and env.model.reg("SENT_B") == 11


@cocotb.test()
async def test_both_down_waits_then_times_out(dut):
    """No network qualifies: the header waits with the host held, then the timeout drops it."""
    env = DnEnv(dut, seed=105, watchdog=20000)
    await started(env)
    node = env.model.node_addr
    prescale, limit = 16, 4

    # TIMEOUT OFF: the header waits until a link returns
    await env.write(TIMEOUT_LIMIT, 0)
    env.link_down(0)
    env.link_down(1)
    await env.cycles(4)
    waiting = env.send([node, 1, 2, 3, EOP])
    await env.cycles(600)
    waiting.expect_nets = {1}
    assert waiting.cycles == [waiting.cycles[0]], f"host characters taken while no network qualified: {waiting}"
    env.link_restore(1)
    await env.drain()
    assert waiting.end_cycle is not None
    assert env.sinks[1].copies and not env.sinks[0].copies

    # TIMEOUT ON: dropped after about `limit` ticks
    await env.write(TIMEOUT_PRESCALE, prescale)
    await env.write(TIMEOUT_LIMIT, limit)
    env.link_down(1)
    await env.cycles(4)
    dropped = env.send([node, *range(20), EOP])
    await env.until(lambda: dropped.end_cycle is not None, limit=prescale * (limit + 4) + 100)
    waited = dropped.cycles[1] - dropped.cycles[0]
    env.log.info("header waited %d cycles, limit %d ticks of %d cycles", waited, limit, prescale)
    assert prescale * (limit - 1) <= waited <= prescale * (limit + 1) + 8, waited
    env.tx.pending.remove(dropped)
    env.model.drop_waiting(dropped)
    env.link_restore(0)
    env.link_restore(1)
    await env.cycles(4)
    env.send([node, 9, EOP])
    await env.finish()
    assert env.model.reg("TX_DISCARDED") == 1


@cocotb.test()
async def test_stuck_network(dut):
    """A network that stops taking characters: abandoned once, out of service, back after its EEP is taken."""
    env = DnEnv(dut, seed=106, watchdog=30000)
    await started(env)
    rng = env.rng
    node = env.model.node_addr
    prescale, limit = 16, 3
    await env.write(TIMEOUT_PRESCALE, prescale)
    await env.write(TIMEOUT_LIMIT, limit)
    env.tx.strict = False
    env.tx.allow_abandon = {0}

    env.sinks[0].hold_after = 10
    first = env.send([node, *payload(rng, 40, 40), EOP])
    await env.until(lambda: first.end_cycle is not None, limit=2000)
    await env.cycles(8)
    env.model.abandon(0)
    assert (await env.read(STATUS)) & 0x4

    # packets while A is out of service go on B alone
    later = [env.send([node, *payload(rng, 0, 30), EOP]) for _ in range(5)]
    await env.until(lambda: all(item.end_cycle is not None for item in later), limit=3000)
    await env.cycles(200)
    assert all(item.nets_seen == {1} for item in later), [item.nets_seen for item in later]
    assert (await env.read(STATUS)) & 0x4

    # A takes its EEP and returns
    env.sinks[0].hold = False
    await env.cycles(10)
    copy = env.sinks[0].copies[-1]
    # ten taken before the hold, at most two from the buffer, then the EEP
    assert copy.chars[-1] == EEP and len(copy.chars) <= 13, copy
    env.model.abandon_done(0)
    await env.read(STATUS)
    again = [env.send([node, *payload(rng, 0, 30), EOP]) for _ in range(3)]
    await env.drain()
    assert all(item.nets_seen == {0, 1} for item in again), [item.nets_seen for item in again]
    await env.finish()
    assert env.tx.abandoned[0] == 1
    assert env.model.reg("ABANDONED_A") == 1


@cocotb.test()
async def test_link_loss_mid_copy(dut):
    """A link lost while a copy is sent: it stops without an end marker, the other copy is whole."""
    env = DnEnv(dut, seed=107, watchdog=30000)
    await started(env)
    rng = env.rng
    node = env.model.node_addr
    env.tx.strict = False
    env.backpressure(net_tx=0.9)

    for trial in range(6):
        net = trial % 2
        item = env.send([node, *payload(rng, 60, 120), EOP])
        await env.until(lambda: len(env.sinks[net].chars) >= 20, limit=2000)
        env.drop_link(net, err=trial % 4 < 2, down=rng.randint(5, 40))
        await env.drain()
        assert item.nets_seen == {0, 1}, item.nets_seen
        cut = env.sinks[net].copies[-1]
        whole = env.sinks[1 - net].copies[-1]
        assert cut.cut and whole.chars[-1] == EOP, (cut, whole)
    await env.finish()
    assert env.model.reg("DELIVERED") == 6
    assert env.model.reg("CUT_A") == 3 and env.model.reg("CUT_B") == 3


@cocotb.test()
async def test_quiet_time(dut):
    """After reset the host waits 3 x AgeMax aging ticks, then the sequence starts at 0 (DN-3)."""
    env = DnEnv(dut, seed=108, watchdog=8000)
    await env.start()
    node = env.model.node_addr
    quiet = env.config.quiet_cycles

    for attempt in range(3):
        item = env.send([node, attempt, EOP])
        assert (await env.read(STATUS)) & 0x10
        if attempt == 2:
            # the quiet time counts aging ticks, whatever the aging period
            await env.write(AGE_PERIOD, 1)
        await env.until(lambda: item.first_cycle is not None, limit=quiet + 100)
        wait = item.first_cycle - env.release
        env.log.info("attempt %d: first host character taken %d cycles after the release", attempt, wait)
        assert quiet - 2 <= wait <= quiet + 2, f"first host character taken {wait} cycles after reset"
        await env.drain()
        assert not (await env.read(STATUS)) & 0x10
        assert env.sinks[0].copies[-1].chars[2:4] == [0, 0]

        # reset in mid-traffic, the host offering from the first cycle after it
        for _ in range(3):
            env.send([node, *range(50), EOP])
        await env.until(lambda: any(sink.chars for sink in env.sinks), limit=200)
        await env.reset(3)
        env.host.queue.clear()


@cocotb.test()
async def test_ctrl_at_copy_choice(dut):
    """CTRL is read at the copy choice: a packet already sent continues on both networks."""
    env = DnEnv(dut, seed=109, watchdog=20000)
    await started(env)
    rng = env.rng
    node = env.model.node_addr
    for net in (0, 1):
        item = env.send([node, *payload(rng, 150, 150), EOP])
        await env.until(lambda: len(env.sinks[net].chars) > 30, limit=500)
        await env.write(CTRL, 1 << (1 - net))
        await env.drain()
        assert item.nets_seen == {0, 1}
        later = env.send([node, 1, EOP])
        await env.drain()
        assert later.nets_seen == {1 - net}
        await env.write(CTRL, 3)
    await env.finish()


@cocotb.test()
async def test_end_marker_bits(dut):
    """Host end markers with bits 7:1 set leave as plain EOP and EEP."""
    env = DnEnv(dut, seed=110, watchdog=20000)
    await started(env)
    node = env.model.node_addr
    for end in (0x1FE, 0x1FF, 0x102, 0x1AB):
        env.send([node, 1, 2, end])
    await env.finish()
    ends = [copy.chars[-1] for sink in env.sinks for copy in sink.copies]
    assert ends == [EOP, EEP, EOP, EEP] * 2, [hex(end) for end in ends]


@cocotb.test()
async def test_no_copy_left(dut):
    """Both copies stopped, by link losses or by the timeout: the rest of the host packet is taken and dropped."""
    env = DnEnv(dut, seed=111, watchdog=30000)
    await started(env)
    rng = env.rng
    node = env.model.node_addr
    env.tx.strict = False
    env.tx.allow_abandon = {0, 1}

    # LINK LOSSES
    item = env.send([node, *payload(rng, 300, 300), EOP])
    await env.until(lambda: len(env.sinks[1].chars) > 40, limit=500)
    env.drop_link(0, down=30)
    env.drop_link(1, err=False, down=30)
    await env.until(lambda: item.end_cycle is not None, limit=1000)
    gaps = [b - a for a, b in zip(item.cycles[50:], item.cycles[51:])]
    assert all(gap == 1 for gap in gaps), f"rest of the packet not taken at one a cycle: {gaps}"
    await env.drain()
    assert all(copy.cut for copy in (env.sinks[0].copies[-1], env.sinks[1].copies[-1]))

    # BOTH ABANDONED
    prescale, limit = 16, 2
    await env.write(TIMEOUT_PRESCALE, prescale)
    await env.write(TIMEOUT_LIMIT, limit)
    env.sinks[0].hold_after = 10
    env.sinks[1].hold_after = 20
    item = env.send([node, *payload(rng, 200, 200), EOP])
    await env.until(lambda: item.end_cycle is not None, limit=2000)
    env.model.abandon(0)
    env.model.abandon(1)
    await env.read(STATUS)

    # no network in service: the next header waits and is dropped by the timeout
    waiting = env.send([node, 1, 2, EOP])
    await env.until(lambda: waiting.end_cycle is not None, limit=2000)
    env.tx.pending.remove(waiting)
    env.model.drop_waiting(waiting)
    for sink in env.sinks:
        sink.hold = False
    await env.cycles(20)
    env.model.abandon_done(0)
    env.model.abandon_done(1)
    await env.read(STATUS)
    again = env.send([node, 3, EOP])
    await env.finish()
    assert again.nets_seen == {0, 1}
    assert env.model.reg("ABANDONED_A") == env.model.reg("ABANDONED_B") == 1


@cocotb.test()
async def test_timeout_restarts(dut):
    """The timeout counts only ticks without progress: a slow network is kept, a stuck one abandoned."""
    env = DnEnv(dut, seed=112, watchdog=40000)
    await started(env)
    rng = env.rng
    node = env.model.node_addr
    prescale, limit = 16, 3
    await env.write(TIMEOUT_PRESCALE, prescale)
    await env.write(TIMEOUT_LIMIT, limit)
    env.tx.allow_abandon = {0}

    # one character every 30 cycles: at most two ticks between two takes
    env.sinks[0].ready_fn = lambda cycle: cycle % 30 == 0
    slow = env.send([node, *payload(rng, 60, 60), EOP])
    await env.drain(quiet=60)
    assert env.sinks[0].copies[-1].chars[-1] == EOP, env.sinks[0].copies[-1]
    assert await env.read(ABANDONED_A) == 0

    # one character every 100 cycles: abandoned after about `limit` ticks
    env.tx.strict = False
    env.sinks[0].ready_fn = lambda cycle: cycle % 100 == 0
    stuck = env.send([node, *payload(rng, 60, 60), EOP])
    await env.until(lambda: stuck.end_cycle is not None, limit=5000)
    env.model.abandon(0)
    await env.until(lambda: env.sinks[0].copies[-1].chars[-1] == EEP, limit=2000)
    env.model.abandon_done(0)
    env.sinks[0].ready_fn = None
    await env.finish()
    assert slow.nets_seen == {0, 1} and env.model.reg("ABANDONED_A") == 1


@cocotb.test()
async def test_out_of_service_ends_with_link(dut):
    """A network out of service after a timeout returns when its link goes down and up again."""
    env = DnEnv(dut, seed=113, watchdog=30000)
    await started(env)
    rng = env.rng
    node = env.model.node_addr
    await env.write(TIMEOUT_PRESCALE, 16)
    await env.write(TIMEOUT_LIMIT, 2)
    env.tx.strict = False
    env.tx.allow_abandon = {1}

    env.sinks[1].hold_after = 5
    item = env.send([node, *payload(rng, 50, 50), EOP])
    await env.until(lambda: item.end_cycle is not None, limit=2000)
    env.model.abandon(1)
    await env.read(STATUS)
    env.drop_link(1, err=True, down=10)
    await env.cycles(4)
    env.model.abandon_done(1)
    env.sinks[1].hold = False
    await env.read(STATUS)
    await env.cycles(20)
    again = env.send([node, 1, 2, EOP])
    await env.finish()
    assert again.nets_seen == {0, 1}, again.nets_seen


@cocotb.test()
async def test_copies_longer_than_buffer(dut):
    """A host packet whose copies exceed BufChars goes out whole and is judged bad on both receivers."""
    env = DnEnv(dut, seed=114, watchdog=30000)
    await started(env)
    rng = env.rng
    node = env.model.node_addr
    buffer = env.config.buf_chars
    env.backpressure(net_tx=0.9, host_rx=0.9)
    for length in (buffer - 4, buffer - 3, buffer + 200):
        env.send([node, *payload(rng, length, length), EOP])
        await env.drain()
    await env.finish()
    assert env.model.reg("BAD_A") == env.model.reg("BAD_B") == 2
    assert env.model.reg("DELIVERED") == 1


@cocotb.test()
async def test_timeout_writes(dut):
    """TIMEOUT_LIMIT written to 0 while a copy is blocked stops the timeout; a limit written again restarts it."""
    env = DnEnv(dut, seed=115, watchdog=30000)
    await started(env)
    rng = env.rng
    node = env.model.node_addr
    prescale = 16
    await env.write(TIMEOUT_PRESCALE, prescale)
    await env.write(TIMEOUT_LIMIT, 6)
    env.tx.strict = False
    env.tx.allow_abandon = {1}

    env.sinks[1].hold_after = 8
    item = env.send([node, *payload(rng, 80, 80), EOP])
    await env.until(lambda: env.sinks[1].hold, limit=500)
    await env.cycles(2 * prescale)
    await env.write(TIMEOUT_LIMIT, 0)
    await env.cycles(40 * prescale)
    assert item.end_cycle is None, "the host packet went on although its copy on B was blocked"
    assert await env.read(ABANDONED_A + 4) == 0

    await env.write(TIMEOUT_LIMIT, 2)
    await env.until(lambda: item.end_cycle is not None, limit=10 * prescale)
    env.model.abandon(1)
    env.sinks[1].hold = False
    await env.until(lambda: env.sinks[1].copies and env.sinks[1].copies[-1].chars[-1] == EEP, limit=200)
    env.model.abandon_done(1)
    await env.finish()
    assert env.model.reg("ABANDONED_B") == 1


@cocotb.test()
async def test_choice_in_first_qualifying_cycle(dut):
    """A waiting header takes the networks that qualify in the first cycle any does: A returning one
    cycle before B gets the copy alone."""
    env = DnEnv(dut, seed=116, watchdog=20000)
    await started(env)
    node = env.model.node_addr
    await env.write(TIMEOUT_LIMIT, 0)
    for first in (0, 1):
        env.link_down(0)
        env.link_down(1)
        await env.cycles(4)
        item = env.send([node, 1, 2, 3, EOP])
        await env.until(lambda: item.first_cycle is not None, limit=100)
        await env.cycles(20)
        item.expect_nets = {first}
        env.at(env.cycle + 1, lambda: env.link_restore(first))
        env.at(env.cycle + 2, lambda: env.link_restore(1 - first))
        await env.drain()
        assert item.nets_seen == {first}, item.nets_seen
        later = env.send([node, 4, EOP])
        await env.drain()
        assert later.nets_seen == {0, 1}
    await env.finish()


@cocotb.test()
async def test_link_event_at_choice(dut):
    """A link-error pulse or a plain fall on A around the copy choice (the cycle after the header's
    transfer): A is chosen, and SENT_A counts, exactly when net_link_up_i is high with no pulse in
    that cycle."""
    env = DnEnv(dut, seed=117, watchdog=30000)
    await started(env)
    node = env.model.node_addr
    env.tx.strict = False
    results = []

    for err in (True, False):
        for offset in (-1, 0, 1, 2):
            await env.drain(quiet=8)
            before = await env.read(SENT_A, check=False)
            item = env.send([node, *range(30), EOP], delay=3)
            header = env.cycle + 4  # offered after three idle cycles, taken at once
            env.drop_link(0, err=err, down=20, cycle=header + offset)
            await env.drain(quiet=8)
            assert item.first_cycle == header, f"header taken in cycle {item.first_cycle}, planned for {header}"
            choice = header + 1
            # a pulse counts as a loss in its own cycle, as a fall does
            up_at_choice = header + offset > choice
            sent = await env.read(SENT_A, check=False) - before
            results.append(("pulse" if err else "fall", offset, sent, int(up_at_choice)))
            await env.cycles(30)
    env.log.info("(event, cycles after the header, SENT_A counted, expected): %s", results)
    await env.finish()
    wrong = [result for result in results if result[2] != result[3]]
    assert not wrong, f"SENT_A against the link at the copy choice (event, offset, counted, expected): {wrong}"
