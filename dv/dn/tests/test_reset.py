import cocotb
from apb_watch import ApbWatch

from dn_agents import SourceItem
from dn_env import DnEnv, payload
from dn_model import (
    AGE_PERIOD, COUNTERS, CTRL, EOP, ID, IRQ_ENABLE, NODE_ADDR, STATUS, TIMEOUT_LIMIT, TIMEOUT_PRESCALE,
)

REGISTERS = [ID, CTRL, NODE_ADDR, TIMEOUT_PRESCALE, TIMEOUT_LIMIT, AGE_PERIOD, IRQ_ENABLE, STATUS]


async def dirty(env):
    """Leave registers away from their reset values."""
    rng = env.rng
    await env.write(TIMEOUT_PRESCALE, rng.randrange(1000, 0x10000))
    await env.write(TIMEOUT_LIMIT, rng.randrange(16, 256))
    await env.write(AGE_PERIOD, rng.randrange(2, 16))
    await env.write(IRQ_ENABLE, rng.getrandbits(7))


async def reset_with_access(env, watch, cycles, kind, addr, at=None):
    """Reset, and issue an APB access in the first cycle after it. Checks its timing and data."""
    count = len(watch.transfers)
    expected = {}

    def first_access():
        # the model has taken its reset values when the release callback runs
        if kind == "write":
            # a node address the host packets can still use, and both networks kept enabled
            value = {NODE_ADDR: env.rng.randint(33, 127), CTRL: 3}.get(addr, env.rng.getrandbits(7))
            expected["error"] = env.model.reg_write(addr, value)
            env.apb.write_nowait(addr, value, error_expected=expected["error"])
        else:
            expected["data"], expected["error"] = env.model.reg_read(addr)
            env.apb.read_nowait(addr, error_expected=expected["error"])

    env.on_release.append(first_access)
    released = await env.reset(cycles, at=at)
    await env.apb.wait()
    await env.until(lambda: len(watch.transfers) > count and watch.transfers[count].done is not None, limit=50)
    transfer = watch.transfers[count]
    assert transfer.setup == released + 1, f"setup in cycle {transfer.setup}, reset released in {released}"
    assert transfer.waits == 0, transfer
    if kind == "read":
        assert transfer.data == expected["data"], f"{addr:#05x} read {transfer.data:#x}, expected {expected['data']:#x}"
    return released


async def works_normally(env, label):
    rng = env.rng
    await env.check_registers(REGISTERS)
    await env.quiet_end()
    node = env.model.node_addr
    remote = env.node(rng.randint(40, 250))
    delivered = len(env.delivered)
    for _ in range(4):
        env.send([node, *payload(rng, 0, 40), EOP])
        remote.packet(payload(rng, 0, 40), skew=[rng.randint(0, 9), rng.randint(0, 9)])
    await env.drain()
    assert len(env.delivered) >= delivered + 8, (label, len(env.delivered) - delivered)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Resets while the host sends, while copies arrive and while the host receives, each with an APB
    access in the first cycle after reset; registers at reset values, the interface works after."""
    env = DnEnv(dut, seed=401, watchdog=60000, latency=(4, 12))
    await env.start()
    watch = ApbWatch(env)
    rng = env.rng
    env.tx.strict = False
    env.backpressure(host_rx=0.8, net_tx=0.8, net_gap=0.1)
    accesses = [("read", ID), ("write", IRQ_ENABLE), ("read", CTRL), ("read", STATUS), ("write", CTRL),
                ("read", 0x090), ("write", NODE_ADDR), ("read", AGE_PERIOD), ("read", COUNTERS[0])]
    phases = ["host sends", "copies arrive", "host receives"] * 3

    for trial, (phase, (kind, addr)) in enumerate(zip(phases, accesses)):
        await dirty(env)
        await env.quiet_end()
        node = env.model.node_addr
        remote = env.node(60 + trial)
        if phase == "host sends":
            env.send([node, *payload(rng, 100, 200), EOP])
            await env.until(lambda: len(env.sinks[0].chars) > rng.randint(5, 60), limit=1000)
        elif phase == "copies arrive":
            items = remote.packet(payload(rng, 100, 200), skew=[0, 3])
            await env.until(lambda: len(items[1].cycles) > rng.randint(1, 80), limit=1000)
        else:
            remote.packet(payload(rng, 100, 200), nets=(trial % 2,))
            await env.until(lambda: len(env.host_sink.chars) > rng.randint(1, 80), limit=1000)
        released = await reset_with_access(env, watch, rng.randint(2, 5), kind, addr)
        env.log.info("trial %d: reset while the %s, released in cycle %d, %s of %#05x in the first cycle",
                     trial, phase, released, kind, addr)
        # copies cut by the reset still come back through the networks and are counted
        await env.drain(quiet=16)
        await env.check_registers(REGISTERS + list(COUNTERS))
        await works_normally(env, f"trial {trial}")
    await env.finish()


@cocotb.test()
async def test_outputs_low_in_reset(dut):
    """A long reset with every input active: ready, valid, PREADY and irq_o stay low throughout."""
    env = DnEnv(dut, seed=402, watchdog=20000)
    await env.start()
    node = env.model.node_addr
    await env.write(IRQ_ENABLE, 0x7F)
    env.inject(0, [node, EOP])
    await env.drain()
    await env.check_irq()
    # every valid and ready input high while the outputs are checked in each reset cycle
    env.offer_in_reset = True
    await env.reset(40)
    env.offer_in_reset = False
    await env.check_registers([IRQ_ENABLE, *COUNTERS])

    # copies waiting at both codecs through a reset are taken in the first cycle after it
    items = [SourceItem([node, 40 + net, 0, 1, EOP]) for net in (0, 1)]
    for net, item in enumerate(items):
        env.sources[net].queue.append(item)
    released = await env.reset(3)
    await env.drain(quiet=8)
    firsts = [item.cycles[0] - released for item in items]
    env.log.info("copies offered through a reset taken in cycles %s after the release", firsts)
    assert firsts == [1, 1], f"first characters taken {firsts} cycles after the release, not in the first cycle"
    await env.check_irq()
