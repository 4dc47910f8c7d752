import cocotb

from env import Env
from model.wwk_model import INVALID_FLAGS, IRQ_ENABLE, IRQ_STATUS
from traffic import EOP, path_packet

IRQ_INVALID_ADDR = 1 << 4


@cocotb.test()
async def test_irq_follows_enable(dut):
    """A cause that is set but not enabled leaves irq_o low."""
    env = Env(dut, seed=1301, watchdog=20_000)
    await env.start()

    env.send(3, [17, 0x11, 0x22, EOP])
    env.send(5, path_packet([9], [0x33, 0x44]))
    stats = await env.finish()
    assert stats["exact"] == 1, stats
    status, _ = env.model.reg_read(IRQ_STATUS)
    assert status == IRQ_INVALID_ADDR and not env.model.irq, status
    await env.check_registers([INVALID_FLAGS, IRQ_STATUS, IRQ_ENABLE])
    await env.check_irq()

    # every other cause enabled
    await env.write(IRQ_ENABLE, 0x3F & ~IRQ_INVALID_ADDR)
    await env.check_irq()

    await env.write(IRQ_ENABLE, IRQ_INVALID_ADDR)
    assert env.model.irq
    await env.check_irq()

    await env.write(IRQ_STATUS, IRQ_INVALID_ADDR)
    await env.check_registers([IRQ_STATUS])
    await env.check_irq()
