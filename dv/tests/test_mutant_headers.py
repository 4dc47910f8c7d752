import cocotb

from env import Env
from model.wwk_model import INVALID_FLAGS, IRQ_ENABLE, IRQ_STATUS
from traffic import EOP, LOGICAL_FIRST, LOGICAL_LAST, payload

# (input, header) on each side of every class boundary
PATH = [(2, 1), (3, 16)]
INVALID = [(4, 17), (5, LOGICAL_FIRST - 1), (8, 255)]
LOGICAL = [(6, LOGICAL_FIRST), (7, LOGICAL_LAST)]


@cocotb.test()
async def test_header_class_bounds(dut):
    """Headers 1, 16, 17, 31, 32, 254 and 255 fall in the classes the header table gives."""
    env = Env(dut, seed=1501, watchdog=20_000)
    await env.start()
    await env.write(IRQ_ENABLE, 1 << 4)
    await env.set_entry(LOGICAL_FIRST, [5], delete=True)
    await env.set_entry(LOGICAL_LAST, [9, 10], delete=False)

    for _ in range(3):
        for port, header in PATH + INVALID + LOGICAL:
            env.send(port, [header, *payload(env.rng, 0, 12), EOP])
    stats = await env.finish()

    assert stats["exact"] == 3 * len(PATH + LOGICAL), stats
    flags, _ = env.model.reg_read(INVALID_FLAGS)
    assert flags == sum(1 << port for port, _ in INVALID), flags
    await env.check_registers([INVALID_FLAGS, IRQ_STATUS])
    await env.check_irq()
