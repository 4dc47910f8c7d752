import cocotb

from env import Env
from model.wwk_model import BUILD, ID
from traffic import LINKS, path_packet


@cocotb.test()
async def test_smoke(dut):
    """Reset, two registers and one packet into every port."""
    env = Env(dut, seed=11, watchdog=20_000)
    await env.start()

    await env.read(ID)
    await env.read(BUILD)

    for port in LINKS:
        target = port % 16 + 1
        env.send(port, path_packet([target], [port, target, 0x55]))
    stats = await env.finish()
    assert stats["exact"] == 16, stats
