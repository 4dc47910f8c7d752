import cocotb

from env import Env
from model import Packet
from model.wwk_model import CMD_DROPPED, ID, INVALID_FLAGS, IRQ_ENABLE, IRQ_STATUS, OP_READ
from traffic import EOP, LINKS, command, entry_value, payload, table_address


@cocotb.test()
async def test_logical_random(dut):
    """Logical addresses with and without deletion, both priorities, masks with port 0."""
    env = Env(dut, seed=201, watchdog=150_000)
    await env.start()
    rng = env.rng
    links = list(LINKS)

    # TABLE
    headers = rng.sample(range(32, 255), 44)
    data_headers = headers[:32]
    for header in data_headers:
        ports = rng.sample(links, rng.choice([1, 1, 2, 3, 4, 8]))
        await env.set_entry(header, ports, delete=rng.random() < 0.5, high=rng.random() < 0.5)
    command_headers = headers[32:36]
    for header in command_headers:
        await env.set_entry(header, [0], delete=True, high=rng.random() < 0.5)
    kept_header = headers[36]
    await env.set_entry(kept_header, [0], delete=False)
    cleared_headers = headers[37:40]
    for header in cleared_headers:
        await env.set_entry(header, [])
    await env.write(IRQ_ENABLE, 0x3F)

    # TRAFFIC
    env.backpressure(ready=0.75, gap=0.15)
    for port in LINKS:
        for _ in range(16):
            roll = rng.random()
            if roll < 0.75:
                chars = [rng.choice(data_headers), *payload(rng, 0, 200), EOP]
            elif roll < 0.85:
                # identical replies to one port may leave in any order, so every command reads ID
                body = command([rng.randint(1, 16)], OP_READ, ID)[1:]
                chars = [rng.choice(command_headers), *body]
            elif roll < 0.90:
                chars = [kept_header, *payload(rng, 0, 20), EOP]
            elif roll < 0.95:
                chars = [rng.choice(cleared_headers), *payload(rng, 0, 40), EOP]
            else:
                chars = [rng.choice(data_headers), EOP]
            env.send(port, chars, delay=rng.randint(0, 5))

    stats = await env.finish()
    assert stats["exact"] == env.board.stats["expected"], stats
    assert stats["exact"] > 150, stats

    await env.check_registers([INVALID_FLAGS, CMD_DROPPED, IRQ_STATUS])
    await env.check_irq()


@cocotb.test()
async def test_logical_priority(dut):
    """A younger high-priority request for a busy port is granted before an older low one."""
    env = Env(dut, seed=202, watchdog=20_000)
    await env.start()
    await env.set_entry(40, [5], delete=True, high=False)
    await env.set_entry(41, [5], delete=True, high=True)
    await env.set_entry(42, [5], delete=False, high=True)

    # input 1 holds port 5 while the others queue behind it
    env.hold(5)
    env.send(1, [5, *range(30), EOP])
    await env.cycles(20)
    env.send(2, [40, 0x22, 0x22, EOP])
    await env.cycles(20)
    env.send(3, [41, 0x33, 0x33, EOP])
    await env.cycles(20)
    env.send(4, [42, 0x44, EOP])
    await env.cycles(40)
    env.hold(5, False)

    stats = await env.finish()
    assert stats["exact"] == 4, stats
    order = [record.chars[0] for record in env.tx_log[5]]
    env.log.info("order on port 5 by first character: %s", [f"{char:#x}" for char in order])
    assert order == [0, 0x33, 42, 0x22], order


@cocotb.test()
async def test_table_write_race(dut):
    """A table write racing a lookup of the same entry: the packet follows the whole old or whole new entry."""
    env = Env(dut, seed=203, watchdog=40_000)
    await env.start()
    header = 77
    old = ([5], True, False)
    new = ([6], False, True)
    outcomes = []

    for offset in range(-16, 17):
        await env.set_entry(header, *old)
        await env.drain(quiet=16)
        before = (len(env.tx_log[5]), len(env.tx_log[6]))
        data = [offset & 0xFF, 0x5A, 0xA5]

        # expect one of the two routes, each whole
        env.board.expect(Packet(1, data + [EOP], {5}), may_vanish=True)
        env.board.expect(Packet(1, [header, *data, EOP], {6}), may_vanish=True)
        item = env.send(1, [header, *data, EOP], delay=30, expect=False)

        write_cycle = env.cycle + 31 + offset
        env.bank.at(write_cycle, lambda: env.apb.write_nowait(table_address(header), entry_value(*new)))
        await env.cycles(60)
        await env.apb.wait()
        env.model.reg_write(table_address(header), entry_value(*new))
        await env.drain(quiet=16)

        after = (len(env.tx_log[5]), len(env.tx_log[6]))
        arrived = (after[0] - before[0], after[1] - before[1])
        assert sum(arrived) == 1, (offset, arrived)
        outcomes.append((item.start_cycle - write_cycle, "old" if arrived[0] else "new"))

    env.log.info("header cycle minus write cycle, and the entry seen: %s", outcomes)
    await env.finish()
    seen = [outcome for _, outcome in sorted(outcomes, reverse=True)]
    switches = sum(1 for first, second in zip(seen, seen[1:]) if first != second)
    assert seen[0] == "new" and seen[-1] == "old" and switches == 1, outcomes
