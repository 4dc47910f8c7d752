import cocotb
from upsets import protected_at

from dn_env import DnEnv, payload
from dn_model import DISAGREE_0, EOP, EXPIRIES, IRQ_STATUS, PARITY_ERRORS
from dn_upsets import NO_TMR, NO_TMR_REASON, flip_at

COUNT_DELAY = 4  # cycles from a flip to its count in the registers
HELD = 6         # single-network packets aged in each period
MARGIN = 16      # cycles left before the next aging step when EXPIRIES is read


@cocotb.skipif(NO_TMR, reason=NO_TMR_REASON)
@cocotb.test()
async def test_aging_count_upset(dut):
    """One replica of the filter's aging count flipped in mid-period, while aged entries wait for their
    twins and traffic runs: no entry expires early, every twin is dropped, and the flip counts once
    in the DISAGREE of its replica."""
    env = DnEnv(dut, seed=921, watchdog=40000)
    await env.start()
    rng = env.rng
    count = protected_at(dut, "u_filter.u_remaining")
    assert hasattr(count, "replicas"), f"{count.name} is not voted"
    await env.quiet_end()
    node = env.model.node_addr
    remote = env.node(0x71, sequence=0x4000)
    others = env.node(0x44)
    length = env.model.age_period * env.config.age_tick_cycles
    half = env.model.age_period // 2

    for replica in range(3):
        # entries that the next step ages, their twins held back
        await env.next_age_step()
        await env.cycles(8)
        held = [remote.packet(payload(rng, 0, 6), nets=(0,), skew=[2 * index, 0])[0] for index in range(HELD)]
        aged = await env.next_age_step()
        assert all(first.end_cycle is not None for first in held), "a first copy missed its period"

        # half a period left: the replica's top bit flipped takes it to 0
        await env.until(lambda: count.read(replica) == half, limit=length)
        flips = []

        def flip(replica=replica, flips=flips):
            value = count.read(replica)
            bit = value.bit_length() - 1
            count.flip(replica, bit)
            flips.append((env.cycle, value, bit))

        flip_at(env, env.cycle + 1, count.name, flip)
        env.model.count(DISAGREE_0 + 4 * replica)

        # twins of the aged entries, judged before the step that frees them, and other traffic
        twins = [env.inject(1, first.chars, delay=index) for index, first in enumerate(held)]
        for _ in range(2):
            env.send([node, *payload(rng, 0, 12), EOP])
            others.packet(payload(rng, 0, 12), skew=[rng.randint(0, 30), rng.randint(0, 30)])
        await env.cycles(COUNT_DELAY)
        flip_cycle, value, bit = flips[0]
        env.log.info("replica %d of the aging count flipped in cycle %d, %d cycles after the step: value %d, bit %d",
                     replica, flip_cycle, flip_cycle - aged, value, bit)
        await env.read(DISAGREE_0 + 4 * replica)
        await env.read(EXPIRIES)

        await env.until(lambda: all(twin.end_cycle is not None for twin in twins), limit=length)
        await env.cycles(4)
        assert env.cycles_to_age_step() > MARGIN, "the twins came too close to the next step"
        await env.read(EXPIRIES)
        await env.drain(quiet=8)

    await env.read(IRQ_STATUS)
    await env.finish()


@cocotb.skipif(NO_TMR, reason=NO_TMR_REASON)
@cocotb.test()
async def test_aging_tick_upset(dut):
    """One replica of the registers' aging-tick count flipped early in the last tick of a period,
    so that it alone would tick half a tick early: the step keeps its cycle, the twins judged just
    before it are dropped, and the flip counts once in the DISAGREE of its replica."""
    env = DnEnv(dut, seed=923, watchdog=40000)
    await env.start()
    tick = protected_at(dut, "u_regs.u_age_count")
    assert hasattr(tick, "replicas"), f"{tick.name} is not voted"
    ticks = env.config.age_tick_cycles
    top = tick.width - 1
    remote = env.node(0x72, sequence=0x2000)

    for replica in range(3):
        # two entries that the next step ages, their twins held back
        await env.next_age_step()
        await env.cycles(8)
        held = [remote.packet([], nets=(0,))[0] for _ in range(2)]
        await env.next_age_step()
        assert all(first.end_cycle is not None for first in held), "a first copy missed its period"

        # one cycle into the last tick of the period, the replica's top bit set would end the
        # tick half a tick early
        await env.until(lambda: env.cycles_to_age_step() == ticks - 1, limit=env.model.age_period * ticks)
        step = env.cycle + env.cycles_to_age_step()
        assert tick.read(replica) < 1 << top, f"{tick.name} replica {replica} reads {tick.read(replica)}"
        flip_at(env, env.cycle + 1, tick.name, lambda replica=replica: tick.flip(replica, top))
        env.model.count(DISAGREE_0 + 4 * replica)

        # twins whose verdicts fall between that early step and the real one
        twins = [env.copy_at(1, held[0].chars, step - 5), env.copy_at(0, held[1].chars, step - 4)]
        await env.until(lambda: all(twin.end_cycle is not None for twin in twins), limit=2 * ticks)
        await env.drain(quiet=8)
        await env.read(DISAGREE_0 + 4 * replica)

    await env.read(EXPIRIES)
    await env.read(IRQ_STATUS)
    await env.finish()


@cocotb.skipif(NO_TMR, reason="the build without TMR keeps no parity on the hit register")
@cocotb.test()
async def test_hit_upset(dut):
    """Each bit of the filter's hit register (32 entry bits and the parity bit) flipped in the cycles
    around a verdict, for first copies and for twins: every flip counts once in PARITY_ERRORS, and the
    judged packet is delivered once."""
    env = DnEnv(dut, seed=922, watchdog=60000)
    await env.start()
    env.check_host = False
    rng = env.rng
    hit = protected_at(dut, "u_filter.u_hit")
    assert hit.bits == 33, f"{hit.name} has {hit.bits} bits"
    remote = env.node(0x72)
    outcomes = []

    for trial in range(2 * hit.bits):
        bit = trial % hit.bits
        twin = trial >= hit.bits
        offset = trial % 5
        sequence = 0x5000 + 4 * trial
        body = payload(rng, 0, 8)
        if twin:
            remote.packet(body, nets=(0,), sequence=sequence)
            await env.drain(quiet=8)
        before = await env.read(PARITY_ERRORS, check=False)
        item = remote.packet(body, nets=(1,), sequence=sequence)[1]
        eop = env.cycle + 1 + len(item.chars)  # scheduled for the next cycle, one character a cycle
        flip_at(env, eop + offset, hit.name, lambda bit=bit: hit.flip(bit))
        await env.drain(quiet=8)
        after = await env.read(PARITY_ERRORS, check=False)
        assert item.end_cycle == eop, f"EOP in cycle {item.end_cycle}, planned for {eop}"
        delivered = env.times_delivered(item.chars)
        outcomes.append((bit, "twin" if twin else "first", offset, after - before, delivered))
    env.log.info("(bit, copy, flip after EOP, PARITY_ERRORS step, deliveries): %s", outcomes)
    uncounted = [outcome for outcome in outcomes if outcome[3] != 1]
    assert not uncounted, f"flips not counted exactly once: {uncounted}"
    wrong = [outcome for outcome in outcomes if outcome[4] != 1]
    assert not wrong, f"packets lost or repeated: {wrong}"
