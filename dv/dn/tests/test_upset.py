import cocotb
from upsets import find_protected

from dn_env import DnEnv, payload
from dn_model import DISAGREE_0, EOP, IRQ_STATUS, PARITY_ERRORS
from dn_upsets import NO_TMR, NO_TMR_REASON, find_tag, flip_at

COUNT_DELAY = 4   # cycles from a flip to its count in the registers
SETTLE = 64       # a parity-protected register must pass its check again within this


async def traffic(env, rng, packets=6):
    node = env.model.node_addr
    remote = env.node(rng.randint(40, 250))
    for _ in range(packets):
        env.send([node, *payload(rng, 0, 60), EOP])
        remote.packet(payload(rng, 0, 60), skew=[rng.randint(0, 8), rng.randint(0, 8)])


@cocotb.test()
async def test_tmr_upsets(dut):
    """One flipped replica under traffic: counted once in the DISAGREE of that replica, traffic unharmed."""
    env = DnEnv(dut, seed=901, watchdog=60000)
    await env.start()
    rng = env.rng
    found = find_protected(dut)
    if not env.config.tmr:
        assert not found.tmr, f"a build without TMR holds replicas: {found.tmr[:2]}"
        env.log.info("build without TMR: %d plain registers, no upset injected", len(found.plain_tmr))
        await env.quiet_end()
        await traffic(env, rng)
        await env.finish()
        return
    assert found.tmr, "no wwk_tmr_reg instance with replicas below the harness"
    env.log.info("%d TMR registers with %d bits", len(found.tmr), sum(r.width for r in found.tmr))

    await env.quiet_end()
    registers = rng.sample(found.tmr, min(24, len(found.tmr)))
    for index, register in enumerate(registers):
        if index % 6 == 0:
            await traffic(env, rng, 3)
        replica = index % 3
        bit = rng.randrange(register.width)
        flip_at(env, env.cycle + 1, register.name, lambda register=register, replica=replica, bit=bit: register.flip(replica, bit))
        env.model.count(DISAGREE_0 + 4 * replica)
        await env.cycles(COUNT_DELAY)
        await env.read(DISAGREE_0 + 4 * replica)
        await env.read(IRQ_STATUS)
    await env.finish()


@cocotb.test()
async def test_parity_upsets(dut):
    """A flipped value or parity bit fails the check: PARITY_ERRORS moves, then stops; traffic unharmed."""
    env = DnEnv(dut, seed=902, watchdog=60000)
    await env.start()
    rng = env.rng
    found = find_protected(dut)
    if not env.config.tmr:
        assert not found.parity, f"a build without TMR holds parity flops: {found.parity[:2]}"
        await env.quiet_end()
        await traffic(env, rng)
        await env.finish()
        return
    assert found.parity, "no wwk_parity_reg instance with a parity flop below the harness"
    env.log.info("%d parity registers: %s", len(found.parity), [r.name for r in found.parity][:8])

    # A register whose consumer does not look at it in the cycle of the flip may fail no check,
    # so a single flip need not count. Every count must stop again, and some flip must count.
    await env.quiet_end()
    counted = []
    for index, register in enumerate(rng.sample(found.parity, min(12, len(found.parity)))):
        if index % 4 == 0:
            await traffic(env, rng, 3)
        before = await env.read(PARITY_ERRORS, check=False)
        bit = rng.randrange(register.bits)
        flip_at(env, env.cycle + 1, register.name, lambda register=register, bit=bit: register.flip(bit))
        await env.cycles(SETTLE)
        after = await env.read(PARITY_ERRORS, check=False)
        await env.cycles(SETTLE)
        stopped = await env.read(PARITY_ERRORS, check=False)
        env.log.info("%s bit %d: PARITY_ERRORS %d -> %d -> %d", register.name, bit, before, after, stopped)
        assert stopped == after, f"{register.name} still failing its check {SETTLE} cycles after the flip"
        if after > before:
            counted.append(register.name)
        env.model.count(PARITY_ERRORS, after - before)
    env.log.info("flips counted in %d of the registers: %s", len(counted), counted)
    assert counted, "no parity flip was counted"
    await env.finish()


@cocotb.skipif(NO_TMR, reason=NO_TMR_REASON)
@cocotb.test()
async def test_tag_upset(dut):
    """A flipped replica bit of a receiver's tag while its copy arrives, turning it into a tag the filter
    holds: counted in DISAGREE, and the packet is neither lost nor dropped as a twin."""
    env = DnEnv(dut, seed=903, watchdog=30000)
    await env.start()
    env.check_host = False
    remote = env.node(0xA5)

    for net in (0, 1):
        # an entry left by a packet sent on the other network alone
        base = 0x3C50 + 16 * net
        remote.packet([1], nets=(1 - net,), sequence=base)
        await env.drain(quiet=8)

        # the next packet on this network alone, a replica of its tag flipped to the one held
        item = remote.packet(list(range(200)), nets=(net,), sequence=base + 1)[net]
        await env.until(lambda: len(item.cycles) > 40, limit=500)
        tag = find_tag(dut, net, 0xA5 << 16 | (base + 1))
        for replica in range(3):
            flip_at(env, env.cycle + 1 + 3 * replica, tag.name, lambda replica=replica: tag.flip(replica, 0))
            env.model.count(DISAGREE_0 + 4 * replica)
        await env.drain(quiet=8)
        delivered = [chars for chars, *_ in env.host_sink.packets if chars[:4] == item.chars[:4]]
        env.log.info("net %d: %s flipped in each replica, packet delivered %d times", net, tag.name, len(delivered))
        assert delivered == [item.chars], f"packet with sequence {base + 1} delivered {len(delivered)} times"
        for replica in range(3):
            await env.read(DISAGREE_0 + 4 * replica)


@cocotb.test()
async def test_upsets_under_twins(dut):
    """Parity flips at random cycles under dense twin traffic: no packet lost or altered, at most one
    duplicate per flip."""
    env = DnEnv(dut, seed=904, watchdog=60000)
    await env.start()
    rng = env.rng
    env.check_host = False
    found = find_protected(dut)
    targets = [register for register in found.parity if ".u_filter." in register.path or ".u_rx." in register.path]
    if not env.config.tmr:
        assert not targets, f"a build without TMR holds parity flops: {targets[:2]}"
        env.log.info("build without TMR: no parity flop to upset, twin traffic only")
    else:
        assert targets, [register.path for register in found.parity]
    remotes = [env.node(source) for source in (60, 61, 62)]
    env.backpressure(host_rx=0.9, net_gap=0.05)

    sent = []
    due = 0
    for _ in range(150):
        due += rng.randint(4, 14)
        items = rng.choice(remotes).packet(payload(rng, 0, 12), skew=[due + rng.randint(0, 6), due + rng.randint(0, 6)])
        sent.append(items[0].chars)
    flips = 0
    while targets and env.cycle < due:
        await env.cycles(rng.randint(20, 60))
        register = rng.choice(targets)
        bit = rng.randrange(register.bits)
        flip_at(env, env.cycle + 1, register.name, lambda register=register, bit=bit: register.flip(bit))
        flips += 1
    await env.drain(quiet=16)

    received = [chars for chars, *_ in env.host_sink.packets]
    counts = {tuple(chars): received.count(chars) for chars in sent}
    lost = [chars[:4] for chars in sent if not counts[tuple(chars)]]
    extra = sum(count - 1 for count in counts.values() if count > 1)
    strange = [chars[:6] for chars in received if chars not in sent]
    parity = await env.read(PARITY_ERRORS, check=False)
    env.log.info("%d flips in %d registers, PARITY_ERRORS %d, %d packets, %d duplicates", flips, len(targets),
                 parity, len(sent), extra)
    assert not strange, f"packets the nodes never sent: {strange[:3]}"
    assert not lost, f"packets lost: {lost[:5]}"
    assert extra <= flips, f"{extra} duplicates from {flips} flips"


@cocotb.skipif(NO_TMR, reason=NO_TMR_REASON)
@cocotb.test()
async def test_tag_upset_at_check(dut):
    """A replica bit of a receiver's tag flipped in the cycles around its EOP, to the tag of an entry the
    filter holds: the packet is still delivered, once."""
    env = DnEnv(dut, seed=905, watchdog=30000)
    await env.start()
    env.check_host = False
    remote = env.node(0xA6)
    outcomes = []

    for trial, offset in enumerate([-1, 0, 1, 2, 3] * 2):
        net = trial % 2
        base = 0x3C00 + 4 * trial
        remote.packet([1], nets=(1 - net,), sequence=base)
        await env.drain(quiet=8)
        item = remote.packet(list(range(8)), nets=(net,), sequence=base + 1)[net]
        eop = env.cycle + 1 + len(item.chars)  # scheduled for the next cycle, one character a cycle
        await env.until(lambda: len(item.cycles) >= 6, limit=100)
        tag = find_tag(dut, net, 0xA6 << 16 | (base + 1))
        replica = trial % 3
        flip_at(env, eop + offset, tag.name, lambda tag=tag, replica=replica: tag.flip(replica, 0))
        await env.drain(quiet=8)
        assert item.end_cycle == eop, f"EOP in cycle {item.end_cycle}, planned for {eop}"
        delivered = [chars for chars, *_ in env.host_sink.packets if chars[:4] == item.chars[:4]]
        outcomes.append((net, offset, len(delivered)))
        env.log.info("net %d, flip %+d cycles from the EOP: packet delivered %d times", net, offset, len(delivered))
    lost = [outcome for outcome in outcomes if outcome[2] != 1]
    assert not lost, f"packets lost or repeated after a tag flip (net, offset, deliveries): {lost}"


def filter_entries(dut):
    """Parity, source and sequence flops of the twin filter's entries."""
    scope = dut.u_dual_net.u_filter
    return scope.parity_q, scope.source_q, scope.sequence_q


def entry_of(dut, source, sequence):
    parity, sources, sequences = filter_entries(dut)
    places = [entry for entry in range(len(parity))
              if int(sources[entry].value) == source and int(sequences[entry].value) == sequence]
    assert len(places) == 1, f"tag {source:#x}/{sequence:#x} held by entries {places}"
    return places[0]


@cocotb.skipif(NO_TMR, reason="the build without TMR keeps no parity on the filter entries")
@cocotb.test()
async def test_filter_entry_parity(dut):
    """The parity bit of the entry holding a first copy's tag flipped under traffic: its twin is
    committed and counted in PARITY_ERRORS, the entry is written again, and a third copy with
    the same tag is dropped as a twin."""
    env = DnEnv(dut, seed=905, watchdog=40000)
    await env.start()
    rng = env.rng
    env.check_host = False
    await env.quiet_end()
    remote = env.node(0xB3)
    others = env.node(0x44)

    trials = []
    for trial in range(4):
        sequence = 0x2200 + 8 * trial
        body = payload(rng, 1, 20)
        first = remote.packet(body, nets=(0,), sequence=sequence)[0]
        for _ in range(3):
            others.packet(payload(rng, 0, 30), skew=[rng.randint(0, 6), rng.randint(0, 6)])
        await env.drain(quiet=8)
        entry = entry_of(dut, 0xB3, sequence)
        parity = filter_entries(dut)[0]

        def flip(entry=entry, parity=parity):
            parity.value = int(parity.value) ^ (1 << entry)

        flip_at(env, env.cycle + 1, "u_filter", flip)
        await env.cycles(2)
        before = await env.read(PARITY_ERRORS, check=False)
        remote.packet(body, nets=(1,), sequence=sequence)
        await env.drain(quiet=8)
        after = await env.read(PARITY_ERRORS, check=False)
        remote.packet(body, nets=(0,), sequence=sequence)
        await env.drain(quiet=8)
        delivered = [chars for chars, *_ in env.host_sink.packets if chars == first.chars]
        trials.append((entry, after - before, len(delivered)))
        env.log.info("trial %d: entry %d flipped, PARITY_ERRORS +%d, delivered %d times", trial, entry,
                     after - before, len(delivered))
        assert after - before == 1, f"the failing hit counted {after - before} times"
        assert len(delivered) == 2, (
            f"tag {sequence:#x} delivered {len(delivered)} times: the twin of a failing entry must be "
            "committed once, and the third copy dropped")
    irq = await env.read(IRQ_STATUS, check=False)
    assert irq & 1 << 1, f"IRQ_STATUS {irq:#x} lacks the parity cause"
