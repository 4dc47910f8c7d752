import cocotb

from env import Env, at_risk
from model import Packet
from model.wwk_model import CMD_DROPPED, INVALID_FLAGS, IRQ_ENABLE, IRQ_STATUS, OP_WRITE, PORT_ENABLE, TIMEOUT_LIMIT
from traffic import EEP, EOP, INVALID_HEADERS, LINKS, command, path_packet, payload, random_route


@cocotb.test()
async def test_header_then_eop(dut):
    """A header followed directly by its end marker, for every header class that forwards."""
    env = Env(dut, seed=301, watchdog=20_000)
    await env.start()
    await env.set_entry(50, [9], delete=True)
    await env.set_entry(51, [10], delete=False)
    await env.set_entry(52, [11, 12], delete=False, high=True)

    for port in LINKS:
        env.send(port, [port % 16 + 1, EOP])
    for port, header in ((1, 50), (2, 51), (3, 52), (4, 50), (5, 51)):
        env.send(port, [header, EOP])
        env.send(port, [header, EEP])
    env.send(6, [0, EOP])
    env.send(7, [3, EEP])

    stats = await env.finish()
    assert stats["exact"] == 27, stats
    await env.check_registers([INVALID_FLAGS, CMD_DROPPED, IRQ_STATUS])


@cocotb.test()
async def test_invalid_and_empty(dut):
    """Invalid headers and empty packets are discarded, and good packets around them pass."""
    env = Env(dut, seed=302, watchdog=40_000)
    await env.start()
    await env.write(IRQ_ENABLE, 1 << 4)
    rng = env.rng
    env.backpressure(ready=0.8, gap=0.2)

    good = 0
    for port in LINKS:
        for _ in range(8):
            roll = rng.random()
            if roll < 0.3:
                env.send(port, [rng.choice(INVALID_HEADERS), *payload(rng, 0, 30), rng.choice([EOP, EEP])])
            elif roll < 0.4:
                env.send(port, [rng.choice([EOP, EEP])])
            elif roll < 0.5:
                # logical headers whose entries are still clear after reset
                env.send(port, [rng.randint(32, 254), *payload(rng, 0, 10), EOP])
            else:
                env.send(port, path_packet(random_route(rng, rng.randint(1, 16)), payload(rng, 0, 40)))
                good += 1

    stats = await env.finish()
    assert stats["exact"] == good, stats
    assert good > 40
    await env.check_registers([INVALID_FLAGS, IRQ_STATUS])
    await env.check_irq()

    await env.write(INVALID_FLAGS, 0x0000_FF0F)
    await env.write(IRQ_STATUS, 1 << 4)
    await env.check_registers([INVALID_FLAGS, IRQ_STATUS])
    await env.check_irq()


@cocotb.test()
async def test_disabled_ports(dut):
    """Packets to, from and through disabled ports, with the timeout off."""
    env = Env(dut, seed=303, watchdog=40_000)
    await env.start()
    await env.write(TIMEOUT_LIMIT, 0)
    await env.set_entry(60, [7, 8], delete=True)
    await env.set_entry(61, [8], delete=True)
    await env.write(PORT_ENABLE, 0x1FFFF & ~(1 << 4) & ~(1 << 8) & ~(1 << 12))

    env.send(1, [4, 1, 2, 3, EOP])          # path to a disabled port
    env.send(2, [61, 4, 5, EOP])            # logical, only port disabled
    env.send(3, [60, 6, 7, EOP])            # logical, one port left
    env.send(12, [5, 8, 9, EOP])            # from a disabled input
    env.send(6, [12, 10, EOP])
    env.send(9, [2, 11, 12, EOP])
    # a command that disables the port of its own reply
    env.send(10, command([3], OP_WRITE, PORT_ENABLE, 0x1FFFF & ~(1 << 3) & ~(1 << 4) & ~(1 << 8) & ~(1 << 12)))
    stats = await env.finish()
    assert stats["exact"] == 2, stats
    await env.check_registers([PORT_ENABLE, INVALID_FLAGS, IRQ_STATUS])

    # enable everything again and check that traffic flows
    await env.write(PORT_ENABLE, 0x1FFFF)
    for port in LINKS:
        env.send(port, [(port + 3) % 16 + 1, port, EOP])
    stats = await env.finish()
    assert stats["exact"] == 18, stats


@cocotb.test()
async def test_input_link_loss(dut):
    """Inputs 1 to 8 lose their links in mid-packet, and the router ends each cut packet with EEP."""
    env = Env(dut, seed=304, watchdog=80_000)
    await env.start()
    rng = env.rng
    env.backpressure(ready=0.8, gap=0.1)

    cut = 0
    for port in range(1, 9):
        for _ in range(10):
            chars = path_packet(random_route(rng, rng.randint(9, 16)), payload(rng, 0, 80))
            if rng.random() < 0.4:
                env.send(port, chars, cut_after=rng.randint(1, len(chars) - 1),
                         cut_err=rng.random() < 0.5, cut_down=rng.randint(1, 60))
                cut += 1
            else:
                env.send(port, chars)

    stats = await env.finish()
    cut_inputs = sum(1 for _, chars, was_cut, _ in env.rx_log if was_cut)
    env.log.info("%d packets planned to be cut, %d cut on the receive side", cut, cut_inputs)
    assert cut_inputs == cut
    assert stats["exact"] == env.board.stats["expected"] == 80, stats
    ends = [record.chars[-1] for port in range(9, 17) for record in env.tx_log[port]]
    assert ends.count(EEP) == cut, (ends.count(EEP), cut)


@cocotb.test()
async def test_output_link_loss(dut):
    """Outputs 9 to 16 lose their links under traffic, then every port carries whole packets."""
    env = Env(dut, seed=305, watchdog=80_000)
    await env.start()
    rng = env.rng
    env.backpressure(ready=0.8, gap=0.1)
    env.flags = at_risk(range(9, 17), may_cut=True, may_vanish=True)

    for port in range(1, 9):
        for _ in range(10):
            env.send(port, path_packet([rng.randint(9, 16)], payload(rng, 20, 150)), delay=rng.randint(0, 20))

    drops = 0
    for _ in range(30):
        await env.cycles(rng.randint(10, 80))
        env.drop_link(rng.randint(9, 16), err=rng.random() < 0.5, down=rng.randint(1, 50))
        drops += 1
    await env.drain()

    cuts = sum(record.cut for port in range(9, 17) for record in env.tx_log[port])
    env.log.info("%d link drops, %d packets cut on the wire", drops, cuts)
    assert cuts > 0

    # after the drops, strict packets to every dropped port
    env.flags = lambda packet, item: {}
    before = env.board.stats["exact"]
    for port in range(1, 9):
        for target in range(9, 17):
            env.send(port, [target, port, target, *payload(rng, 0, 20), EOP])
    stats = await env.finish()
    assert stats["exact"] == before + 64, stats


@cocotb.test()
async def test_disable_while_waiting(dut):
    """A disable that empties a waiting request's mask discards the packet and flags its input."""
    env = Env(dut, seed=306, watchdog=20_000)
    await env.start()
    await env.write(TIMEOUT_LIMIT, 0)

    env.drop_link(9, err=False, down=300)
    await env.cycles(4)
    env.send(1, [9, 1, 2, 3, EOP], flags={"may_vanish": True})
    await env.cycles(60)
    await env.write(PORT_ENABLE, 0x1FFFF & ~(1 << 9))
    await env.cycles(300)
    await env.write(PORT_ENABLE, 0x1FFFF)
    env.send(1, [9, 4, 5, EOP])

    stats = await env.finish()
    assert stats["exact"] == 1, stats
    assert [record.chars for record in env.tx_log[9]] == [[4, 5, EOP]]
    flags = await env.read(INVALID_FLAGS, check=False)
    env.log.info("INVALID_FLAGS %#x", flags)
    assert flags == 1 << 1, hex(flags)


@cocotb.test()
async def test_disable_during_packet(dut):
    """A packet already past its header when its input and output are disabled completes."""
    env = Env(dut, seed=307, watchdog=20_000)
    await env.start()
    env.codec(3).gap = 0.5
    data = payload(env.rng, 200, 200)
    env.send(3, [10, *data, EOP], expect=False)
    env.board.expect(Packet(3, [*data, EOP], {10}))
    await env.until(lambda: env.codec(10).tx_count > 20)
    await env.write(PORT_ENABLE, 0x1FFFF & ~(1 << 3) & ~(1 << 10))
    await env.cycles(20)
    env.send(3, [11, 1, 2, EOP])
    env.send(4, [10, 3, 4, EOP])

    stats = await env.finish()
    assert stats["exact"] == 1, stats
    assert env.tx_log[11] == [] and len(env.tx_log[10]) == 1
    await env.check_registers([PORT_ENABLE, INVALID_FLAGS])


@cocotb.test()
async def test_group_with_link_down(dut):
    """A logical packet never waits on a port that is down while another port of its mask is up."""
    env = Env(dut, seed=308, watchdog=20_000)
    await env.start()
    await env.set_entry(90, [9, 10], delete=True)
    await env.set_entry(91, [11, 12, 13], delete=False)
    env.drop_link(9, err=False, down=3000)
    env.drop_link(12, err=True, down=3000)
    await env.cycles(4)
    env.backpressure(ready=0.6, gap=0.2)

    for source in (1, 2, 3, 4, 5, 6):
        for _ in range(6):
            env.send(source, [env.rng.choice([90, 91]), *payload(env.rng, 0, 40), EOP])
    stats = await env.finish()
    assert stats["exact"] == 36, stats
    assert env.tx_log[9] == [] and env.tx_log[12] == []
