import cocotb

from env import Env
from model.wwk_model import CMD_DROPPED, ID, INVALID_FLAGS, IRQ_ENABLE, IRQ_STATUS, OP_READ, OP_WRITE, SCRUB_PERIOD
from traffic import command

INPUT_0 = 1 << 0


@cocotb.test()
async def test_reply_to_port_zero(dut):
    """A reply whose path leads back to port 0 has an empty effective mask and is discarded."""
    env = Env(dut, seed=1401, watchdog=20_000)
    await env.start()
    await env.write(IRQ_ENABLE, 1 << 4)

    env.send(6, command([0], OP_READ, ID))
    await env.drain(quiet=24)
    env.send(7, command([0, 4], OP_WRITE, SCRUB_PERIOD, 77))
    await env.drain(quiet=24)
    env.send(8, command([2], OP_READ, SCRUB_PERIOD))
    stats = await env.finish()

    assert stats["exact"] == 1, stats
    flags, _ = env.model.reg_read(INVALID_FLAGS)
    assert flags == INPUT_0, flags
    await env.check_registers([INVALID_FLAGS, CMD_DROPPED, IRQ_STATUS, SCRUB_PERIOD])
    await env.check_irq()
