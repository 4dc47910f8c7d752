import cocotb

from dn_agents import SourceItem
from dn_env import BULK_DEST, DnEnv
from dn_model import AGE_PERIOD, EOP, NODE_ADDR, SEQ_MODULO, tag_chars

LEFT = 5  # packets sent through the testbench on either side of the wrap
TRANSIT_SHORT = 8  # the old copy's transit is this many cycles under one aging period


@cocotb.test()
async def test_sequence_wrap_transmit(dut):
    """The node's sequence number wraps from 65,535 to 0 while every packet comes back to the node
    over both networks, and packets keep arriving once each (DN-2). SENT_A, SENT_B, TWINS and
    DELIVERED saturate at 0xFFFF on the way."""
    env = DnEnv(dut, seed=701, watchdog=600_000)
    await env.start()
    await env.write(NODE_ADDR, BULK_DEST)
    await env.quiet_end()
    node = env.model.node_addr

    count = SEQ_MODULO - LEFT
    sent, copies, delivered, errors, cycles = await env.bulk(count)
    env.log.info("bulk: %d packets, %d copies, %d delivered, %d sequence errors in %d cycles, %.2f cycles a packet",
                 sent, copies, delivered, errors, cycles, cycles / max(sent, 1))
    assert sent == count and copies == 2 * count and errors == 0, (sent, copies, errors)
    assert delivered == count, f"{delivered} of {count} packets delivered"
    await env.check_counters()

    # across the wrap through the testbench's networks, each packet delivered once
    items = [env.send([node, index, EOP]) for index in range(2 * LEFT)]
    await env.finish()
    sequences = [item.sequence for item in items]
    assert sequences == [*range(SEQ_MODULO - LEFT, SEQ_MODULO), *range(LEFT)], sequences
    tags = [chars[2] << 8 | chars[3] for chars, *_ in env.delivered]
    assert sorted(tags) == sorted(sequences), tags
    for name in ("SENT_A", "SENT_B", "TWINS", "DELIVERED"):
        assert env.model.reg(name) == 0xFFFF, (name, env.model.reg(name))


@cocotb.test()
async def test_bulk_keeps_aging_schedule(dut):
    """The aging schedule of the model stays on the design's after the loop has slept through the bulk source."""
    env = DnEnv(dut, seed=702, watchdog=20_000)
    await env.start()
    await env.write(NODE_ADDR, BULK_DEST)
    await env.quiet_end()
    sent, copies, delivered, errors, cycles = await env.bulk(101)
    assert sent == 101 and copies == 202 and delivered == 101 and errors == 0
    remote = env.node(150)
    await env.write(AGE_PERIOD, 2)
    for _ in range(3):
        # a twin sent just inside the lifetime of its entry, a few cycles before the freeing step
        count = len(env.age_steps)
        await env.until(lambda: len(env.age_steps) > count, limit=2000)
        step = env.age_steps[-1]
        item = remote.packet([1], nets=(0,))[0]
        await env.drain(quiet=4)
        await env.until(lambda: env.cycle >= step + 2 * 2 * env.config.age_tick_cycles - 10, limit=2000)
        env.inject(1, item.chars)
        await env.drain(quiet=4)
    await env.finish()


@cocotb.test()
async def test_wrap_three_periods(dut):
    """The three-period rule on sequence numbers, at its limit. A remote node's packet n reaches this node
    on B only after a transit just under one aging period, its EOP just before an aging step, so its
    entry lives the longest. The node's sequence then comes round and packet n + 65,536 arrives with
    the same tag, sent 2.5, about 3 (its verdict in the cycle of the step that frees the old entry,
    and one cycle later) or exactly 3 maximum aging periods after packet n. Within three periods it
    is dropped as a twin and never delivered; at three periods it is delivered once. The 65,535
    packets in between go to other nodes and are not simulated."""
    env = DnEnv(dut, seed=703, watchdog=20_000)
    await env.start()
    period = env.config.age_max * env.config.age_tick_cycles
    node = env.model.node_addr
    outcomes = []

    for trial, case in enumerate(("2.5 periods", "verdict at the freeing step", "one cycle later", "3 periods")):
        source = 0x91 + trial
        old = [*tag_chars(node, source, SEQ_MODULO - 1), trial, EOP]
        new = [*tag_chars(node, source, SEQ_MODULO - 1), trial, 0x99, EOP]
        step = env.model.next_step() + period
        old_eop = step - 1
        sent = old_eop - (period - TRANSIT_SHORT)
        freeing = step + 2 * period
        new_eop = {"2.5 periods": sent + 5 * period // 2 + len(new),
                   "verdict at the freeing step": freeing - 2,
                   "one cycle later": freeing - 1,
                   "3 periods": sent + 3 * period + len(new)}[case]
        first = SourceItem(old)
        again = SourceItem(new)
        env.networks[1].schedule(first, old_eop - len(old))
        env.networks[1].schedule(again, new_eop - len(new))
        await env.until(lambda: again.end_cycle is not None, limit=4 * period)
        await env.drain(quiet=8)
        assert (first.end_cycle, again.end_cycle) == (old_eop, new_eop), "a copy was held back"
        assert first.copy.judged == step + 1 and step in env.age_steps

        delivered = sum(packet[0] == new for packet in env.host_sink.packets)
        outcomes.append((case, new_eop - sent, again.copy.outcome, delivered))
        env.log.info("%s: packet n + 65,536 taken %d cycles after packet n was sent, %s, delivered %d times",
                     case, new_eop - sent, again.copy.outcome, delivered)
        if new_eop - sent - len(new) >= 3 * period:
            assert again.copy.outcome == "commit" and delivered == 1
    assert [outcome[2] for outcome in outcomes] == ["twin", "twin", "commit", "commit"], outcomes
    assert [outcome[3] for outcome in outcomes] == [0, 0, 1, 1], outcomes
    await env.finish()
