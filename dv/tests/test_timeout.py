import cocotb

from env import Env
from model.wwk_model import IRQ_ENABLE, IRQ_STATUS, TIMEOUT_FLAGS
from traffic import EEP, EOP, payload


PRESCALE = 16
LIMIT = 2
# the count reaches the limit within LIMIT + 1 prescaler periods of the last progress
EXPIRY = (LIMIT + 1) * PRESCALE


@cocotb.test()
async def test_timeout_ready_low(dut):
    """A codec holds ready low, the input times out and the output ends the packet with EEP."""
    env = Env(dut, seed=401, watchdog=20_000)
    await env.start()
    await env.set_timeout(PRESCALE, LIMIT)
    await env.write(IRQ_ENABLE, 1 << 3)

    env.hold(5)
    first = env.send(3, [5, *payload(env.rng, 100, 100), EOP], flags={"may_truncate": True})
    await env.until(lambda: first.end_cycle is not None)
    await env.cycles(EXPIRY + 40)
    env.model.note_timeout(3)
    env.hold(5, False)

    second = [5, *payload(env.rng, 30, 30), EOP]
    env.send(3, second)
    stats = await env.finish()
    assert stats["truncated"] == 1 and stats["exact"] == 1, stats

    records = env.tx_log[5]
    env.log.info("port 5 carried %s", records)
    assert records[0].chars[-1] == EEP and len(records[0].chars) < 101
    assert records[1].chars == second[1:]
    await env.check_registers([TIMEOUT_FLAGS, IRQ_STATUS])
    await env.check_irq()


@cocotb.test()
async def test_timeout_waiting(dut):
    """A request for a port whose link stays down is withdrawn, and nothing of it leaves."""
    env = Env(dut, seed=402, watchdog=20_000)
    await env.start()
    await env.set_timeout(PRESCALE, LIMIT)

    env.drop_link(9, err=False, down=600)
    await env.cycles(4)
    env.send(2, [9, *payload(env.rng, 40, 40), EOP], flags={"may_vanish": True})
    env.send(2, [10, 1, 2, 3, EOP])
    await env.cycles(EXPIRY + 60)
    env.model.note_timeout(2)
    await env.cycles(600)

    env.send(2, [9, 4, 5, 6, EOP])
    stats = await env.finish()
    assert stats["exact"] == 2 and stats["vanished"] + stats["unmatched_optional"] == 1, stats
    assert [record.chars for record in env.tx_log[9]] == [[4, 5, 6, EOP]]
    await env.check_registers([TIMEOUT_FLAGS, IRQ_STATUS])
