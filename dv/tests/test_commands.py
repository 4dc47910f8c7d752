import cocotb

from env import Env
from model.wwk_model import CMD_DROPPED, ID, IRQ_ENABLE, IRQ_STATUS, OP_READ, OP_WRITE, SCRUB_PERIOD
from traffic import EEP, EOP, LINKS, command, table_address

READABLE = [0x000, 0x004, 0x008, 0x00C, 0x010, 0x014, 0x018, 0x01C, 0x024, 0x03C, 0x044]


def bitwise_crc8(data):
    crc = 0
    for byte in data:
        for bit in range(7, -1, -1):
            feedback = (crc >> 7 ^ byte >> bit) & 1
            crc = (crc << 1) & 0xFF ^ (0x07 if feedback else 0)
    return crc


def malformed(rng, reply_path):
    """A command that draws an error reply or none at all."""
    kind = rng.choice(["crc", "long", "short", "opcode", "unmapped", "high", "eep", "zero", "nine", "cut"])
    address = rng.choice(READABLE)
    if kind == "crc":
        chars = command(reply_path, OP_READ, address)
        chars[-2] ^= 1 << rng.randint(0, 7)
    elif kind == "long":
        chars = command(reply_path, OP_READ, address)
        chars[-1:-1] = [rng.randrange(256)]
    elif kind == "short":
        chars = command(reply_path, OP_WRITE, address, rng.getrandbits(32))
        del chars[-3]
    elif kind == "opcode":
        chars = command(reply_path, rng.choice([0, 3, 0x81, 0xFF]), address)
    elif kind == "unmapped":
        chars = command(reply_path, OP_READ, rng.choice([0x050, 0x200, 0xFFC]))
    elif kind == "high":
        chars = command(reply_path, OP_WRITE, 0x1000 | SCRUB_PERIOD, 5)
    elif kind == "eep":
        chars = command(reply_path, OP_WRITE, SCRUB_PERIOD, 9, end=EEP)
    elif kind == "zero":
        chars = command([], OP_READ, address)
    elif kind == "nine":
        chars = command([1] * 9, OP_READ, address)
    else:
        chars = [0, len(reply_path) + 2, *reply_path, EOP]
    return kind, chars


@cocotb.test()
async def test_commands(dut):
    """Use case 4: command packets read and write the registers and answer as the model says."""
    env = Env(dut, seed=901, watchdog=80_000)
    await env.start()
    rng = env.rng
    await env.write(IRQ_ENABLE, 1 << 5)

    kinds = {}
    for _ in range(80):
        source = rng.randint(1, 16)
        reply_path = [rng.randint(1, 16), *(rng.randrange(256) for _ in range(rng.randint(0, 7)))]
        roll = rng.random()
        if roll < 0.3:
            kind, chars = "read", command(reply_path, OP_READ, rng.choice(READABLE))
        elif roll < 0.45:
            kind, chars = "write", command(reply_path, OP_WRITE, rng.choice([SCRUB_PERIOD, IRQ_ENABLE]),
                                           rng.getrandbits(32))
        elif roll < 0.6:
            header = rng.randint(32, 254)
            kind, chars = "table", command(reply_path, OP_WRITE, table_address(header), rng.getrandbits(19))
        elif roll < 0.7:
            kind, chars = "table read", command(reply_path, OP_READ, table_address(rng.randint(32, 254)))
        else:
            kind, chars = malformed(rng, reply_path)
        kinds[kind] = kinds.get(kind, 0) + 1
        env.send(source, chars)
        await env.drain(quiet=24)

    env.log.info("commands sent: %s", kinds)
    await env.check_registers([CMD_DROPPED, IRQ_STATUS, SCRUB_PERIOD, IRQ_ENABLE])
    await env.check_irq()

    # concurrent commands, all reading ID so that replies to one port are alike
    for source in LINKS:
        env.send(source, command([rng.randint(1, 16)], OP_READ, ID))
    stats = await env.finish()
    assert stats["exact"] == env.board.stats["expected"] > 70, stats


@cocotb.test()
async def test_command_crc_values(dut):
    """A reply to a read of ID, checked field by field with a CRC-8 computed bit by bit."""
    env = Env(dut, seed=902, watchdog=20_000)
    await env.start()
    env.send(2, command([7, 0x55], OP_READ, ID))
    stats = await env.finish()
    assert stats["exact"] == 1, stats

    reply = env.tx_log[7][0].chars
    fields = reply[1:-2]
    env.log.info("reply %s", [f"{char:#x}" for char in reply])
    assert reply[0] == 0x55 and reply[-1] == EOP and len(fields) == 8
    assert fields[0] == 0 and fields[1] == OP_READ and fields[2:4] == [0, 0]
    assert fields[4:8] == [0x57, 0x57, 0x4B, 0x01]
    assert reply[-2] == bitwise_crc8(fields)
