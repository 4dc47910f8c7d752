import cocotb

from dn_env import DnEnv
from dn_model import DISAGREE_0
from dn_upsets import NO_TMR, NO_TMR_REASON, find_tag, flip_at


@cocotb.skipif(NO_TMR, reason=NO_TMR_REASON)
@cocotb.test()
async def test_tag_upset_while_check_waits(dut):
    """Both receivers ask the filter in the same cycle, and a replica of one's tag flips while it waits its
    turn: both packets are delivered once and the upset is counted."""
    env = DnEnv(dut, seed=906, watchdog=30000)
    await env.start()
    env.check_host = False
    remote = env.node(52)
    outcomes = []
    disagree = []

    for trial in range(12):
        net = trial % 2
        offset = trial // 2 % 3
        base = 200 + 4 * trial
        remote.packet([1], nets=(1,), sequence=base)
        await env.drain(quiet=8)
        items = [remote.packet(list(range(8)), nets=(other,), sequence=base + 1 + other, step=False)[other]
                 for other in (0, 1)]
        eop = env.cycle + 1 + len(items[0].chars)
        await env.until(lambda: len(items[net].cycles) >= 6, limit=100)
        tag = find_tag(dut, net, 52 << 16 | (base + 1 + net))
        replica = trial % 3
        flip_at(env, eop + offset, tag.name, lambda tag=tag, replica=replica: tag.flip(replica, 0))
        disagree.append(replica)
        await env.drain(quiet=8)
        assert [item.end_cycle for item in items] == [eop, eop], [item.end_cycle for item in items]
        counts = [sum(chars[:4] == item.chars[:4] for chars, *_ in env.host_sink.packets) for item in items]
        outcomes.append((net, offset, counts))
        env.log.info("flip of net %d's tag %+d cycles from the EOPs: deliveries %s", net, offset, counts)
    for replica in range(3):
        got = await env.read(DISAGREE_0 + 4 * replica, check=False)
        assert got == disagree.count(replica), f"DISAGREE_{replica} is {got}, {disagree.count(replica)} flips"
    wrong = [outcome for outcome in outcomes if outcome[2] != [1, 1]]
    assert not wrong, f"packets lost or repeated (net, offset, deliveries): {wrong}"


@cocotb.skipif(NO_TMR, reason=NO_TMR_REASON)
@cocotb.test()
async def test_tag_upset_to_held_tag(dut):
    """As above, with the flipped replica holding a tag the filter holds: the packet, sent on one network
    only, must not be dropped as a twin."""
    env = DnEnv(dut, seed=907, watchdog=30000)
    await env.start()
    env.check_host = False
    remote = env.node(53)
    outcomes = []

    for trial in range(6):
        offset = trial % 3
        held = 300 + 8 * trial  # even, so that flipping bit 0 of held + 1 gives it
        remote.packet([1], nets=(0,), sequence=held)
        await env.drain(quiet=8)
        # B served last, so that A goes first and B's check waits
        remote.packet([2], nets=(1,), sequence=held + 4)
        await env.drain(quiet=8)
        first = remote.packet(list(range(8)), nets=(0,), sequence=held + 2, step=False)[0]
        victim = remote.packet(list(range(8)), nets=(1,), sequence=held + 1, step=False)[1]
        eop = env.cycle + 1 + len(victim.chars)
        await env.until(lambda: len(victim.cycles) >= 6, limit=100)
        tag = find_tag(dut, 1, 53 << 16 | (held + 1))
        flip_at(env, eop + offset, tag.name, lambda tag=tag, replica=trial % 3: tag.flip(replica, 0))
        await env.drain(quiet=8)
        assert first.end_cycle == victim.end_cycle == eop, (first.end_cycle, victim.end_cycle, eop)
        count = sum(chars[:4] == victim.chars[:4] for chars, *_ in env.host_sink.packets)
        outcomes.append((offset, count))
        env.log.info("flip %+d cycles from the EOPs: the packet on B delivered %d times", offset, count)
    wrong = [outcome for outcome in outcomes if outcome[1] != 1]
    assert not wrong, f"packet on B lost or repeated (offset, deliveries): {wrong}"
