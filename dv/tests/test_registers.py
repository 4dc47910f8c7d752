import cocotb

from env import Env
from model.wwk_model import PORT_ENABLE, TIMEOUT_LIMIT, TIMEOUT_PRESCALE
from traffic import table_address

REGISTERS = list(range(0x000, 0x050, 4))
UNMAPPED = [0x050, 0x054, 0x100, 0x200, 0x3FC, table_address(255) + 4, 0x7FC, 0xFFC]
UNALIGNED = [0x001, 0x006, 0x00F, 0x403, 0x77E]
TABLE_FIRST = table_address(32)
TABLE_LAST = table_address(255)


@cocotb.test()
async def test_register_reset_values(dut):
    """Every register, the table window and unmapped addresses read as the model says after reset."""
    env = Env(dut, seed=801, watchdog=30_000)
    await env.start()

    await env.check_registers(REGISTERS)
    await env.check_registers(UNMAPPED)
    await env.check_registers(UNALIGNED)
    await env.check_registers([TABLE_FIRST, TABLE_LAST, *(table_address(header) for header in range(40, 255, 23))])
    await env.check_irq()
    env.log.info("read %d registers, %d unmapped addresses and the table window", len(REGISTERS), len(UNMAPPED))
    stats = await env.finish()
    assert not stats.get("observed"), stats


@cocotb.test()
async def test_register_access(dut):
    """Random writes with random byte strobes, read back against the model."""
    env = Env(dut, seed=802, watchdog=60_000)
    await env.start()
    rng = env.rng

    # keep the ports enabled and the timeout slow, so the router stays quiet
    writable = [address for address in REGISTERS if address not in (PORT_ENABLE, TIMEOUT_PRESCALE, TIMEOUT_LIMIT)]
    for _ in range(120):
        address = rng.choice(writable + UNMAPPED + UNALIGNED[:3])
        await env.write(address, rng.getrandbits(32), strb=rng.randint(0, 15))
        await env.read(address)

    for _ in range(60):
        address = table_address(rng.randint(32, 254))
        strobe = 0xF if rng.random() < 0.7 else rng.randint(0, 14)
        await env.write(address, rng.getrandbits(32), strb=strobe)
        await env.read(address)

    for address in (PORT_ENABLE, TIMEOUT_PRESCALE, TIMEOUT_LIMIT):
        for _ in range(8):
            await env.write(address, rng.getrandbits(32), strb=rng.randint(0, 15))
            await env.read(address)
    await env.write(PORT_ENABLE, 0x1FFFF)

    await env.check_registers(REGISTERS)
    await env.check_irq()
    env.log.info("checked %d APB accesses", env.apb.tx_id)
    assert env.apb.tx_id > 400
    stats = await env.finish()
    assert not stats.get("observed"), stats
