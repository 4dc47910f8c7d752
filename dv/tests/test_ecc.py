from collections import Counter

import cocotb
from cocotb.triggers import FallingEdge

from builds import build_options, check_build
from env import Env
from model.wwk_model import (
    CMD_DROPPED, ECC_CORRECTED, ECC_LAST_INDEX, ECC_UNCORRECTABLE, INVALID_FLAGS, IRQ_CORRECTED, IRQ_ENABLE,
    IRQ_STATUS, IRQ_UNCORRECTABLE, OP_READ, SCRUB_PERIOD, STATUS_UNCORRECTABLE,
)
from table_ram import STORED_BITS, TableRam
from traffic import EOP, LINKS, LOGICAL_FIRST, command, payload, table_address

SCRUB_FAST = 2
SCRUB_WORDS = 223  # entry 223 is never scrubbed
ECC_REGISTERS = [ECC_CORRECTED, ECC_UNCORRECTABLE, IRQ_STATUS, INVALID_FLAGS, CMD_DROPPED]


class Traffic:
    """Tagged path and logical packets from every input."""

    def __init__(self, env, headers, logical=0.7, longest=40):
        self.env = env
        self.headers = list(headers)
        self.logical = logical
        self.longest = longest
        self.sequence = Counter()

    def packet(self, source, headers=None):
        rng = self.env.rng
        self.sequence[source] += 1
        body = [source, self.sequence[source] & 0xFF, *payload(rng, 0, self.longest)]
        if rng.random() < self.logical:
            return [rng.choice(headers or self.headers), *body, EOP]
        return [rng.randint(1, 16), *body, EOP]

    def top_up(self, depth=2, headers=None):
        for source in LINKS:
            while len(self.env.codec(source).queue) < depth:
                self.env.send(source, self.packet(source, headers), delay=self.env.rng.randint(0, 3))

    async def run(self, cycles, step=20, headers=None):
        for _ in range(0, cycles, step):
            self.top_up(headers=headers)
            await self.env.cycles(step)


async def table_setup(env, count):
    rng = env.rng
    headers = rng.sample(range(LOGICAL_FIRST, 255), count)
    for header in headers:
        ports = rng.sample(list(LINKS), rng.randint(1, 4))
        await env.set_entry(header, ports, delete=rng.random() < 0.5, high=rng.random() < 0.3)
    return headers


def in_flight(env, header):
    """A packet with this header went in and the model has not seen its end yet."""
    return any(codec.accepted and codec.accepted[0] == header for codec in env.bank.ports.values())


async def inject(env, ram, header, bits, limit=3000):
    """Flip `bits` of the header's word while no packet with that header is in flight.

    The model takes a packet when its end marker is in, and the router looks it up at its
    header, so a flip between the two would be seen by one and not the other.
    """
    index = header - LOGICAL_FIRST
    for _ in range(limit):
        await FallingEdge(env.dut.clk)
        if not in_flight(env, header):
            clean = ram.word(index)
            bad = ram.flip(index, bits)
            env.model.inject_table_error(index, len(bits))
            return clean, bad
    raise AssertionError(f"header {header} stayed in flight for {limit} cycles")


async def lookups_of(env, header, count):
    """`count` packets with this header alone, so that the last error index is known."""
    for number in range(count):
        env.send(env.rng.randint(1, 16), [header, 0xEC, number, EOP])
        await env.drain(quiet=16)


@cocotb.test()
async def test_single_bit_errors(dut):
    """Single-bit errors in table words under traffic are corrected, counted per lookup and scrubbed."""
    env = Env(dut, seed=1501, watchdog=80_000, **build_options())
    await env.start()
    await check_build(env)
    ram = TableRam(dut)
    rng = env.rng
    await env.write(SCRUB_PERIOD, 0)
    await env.write(IRQ_ENABLE, 1 << IRQ_CORRECTED)
    headers = await table_setup(env, 16)
    traffic = Traffic(env, headers)
    for port in LINKS:
        env.backpressure(ready=rng.choice([1.0, 0.8]), gap=rng.choice([0.0, 0.2]), ports=[port])

    # ERRORS UNDER TRAFFIC
    flipped = {}
    for header in rng.sample(headers, 12):
        traffic.top_up()
        await env.cycles(rng.randint(10, 40))
        bit = rng.randrange(STORED_BITS)
        clean, bad = await inject(env, ram, header, [bit])
        flipped[header - LOGICAL_FIRST] = (clean, bad, bit)
    await traffic.run(600)
    stats = await env.finish()
    assert stats["exact"] == env.board.stats["expected"] > 300, stats

    corrected = await env.read(ECC_CORRECTED)
    await env.check_registers(ECC_REGISTERS)
    await env.check_irq()
    last = await env.read(ECC_LAST_INDEX, check=False)
    env.log.info("%d words with one flipped bit (index: bit %s), %d lookups corrected, last index %d",
                 len(flipped), {index: bit for index, (_, _, bit) in sorted(flipped.items())}, corrected, last)
    assert corrected >= 2 * len(flipped), corrected
    assert last in flipped, (last, sorted(flipped))

    # NO WRITE-BACK ON LOOKUPS
    for index, (clean, bad, bit) in flipped.items():
        assert ram.word(index) == bad, f"word {index} changed from {bad:#09x} to {ram.word(index):#09x} by lookups"
    header = LOGICAL_FIRST + rng.choice(sorted(flipped))
    await lookups_of(env, header, 3)
    await env.check_registers([ECC_CORRECTED, ECC_LAST_INDEX])

    # CONFIGURATION READS CORRECT WITHOUT COUNTING
    for index in rng.sample(sorted(flipped), 4):
        await env.read(table_address(LOGICAL_FIRST + index))
        env.send(rng.randint(1, 16), command([rng.randint(1, 16)], OP_READ, table_address(LOGICAL_FIRST + index)))
        await env.drain(quiet=16)
    stats = await env.finish()
    assert stats["exact"] == env.board.stats["expected"], stats
    await env.check_registers(ECC_REGISTERS + [ECC_LAST_INDEX])

    # SCRUBBER REPAIRS
    before = env.model.reg_read(ECC_CORRECTED)[0]
    await env.write(SCRUB_PERIOD, SCRUB_FAST)
    await env.cycles(3 * SCRUB_WORDS * SCRUB_FAST + 64)
    await env.write(SCRUB_PERIOD, 0)
    last = await env.read(ECC_LAST_INDEX, check=False)
    assert last in flipped, (last, sorted(flipped))

    # the scrubber goes through the entries in turn, so the one it reported last ends its order
    order = sorted(flipped, key=lambda index: (index - last - 1) % SCRUB_WORDS)
    for index in order:
        env.model.note_scrub(index)
    scrubbed = await env.read(ECC_CORRECTED)
    await env.check_registers(ECC_REGISTERS + [ECC_LAST_INDEX])
    for index, (clean, bad, bit) in flipped.items():
        assert ram.word(index) == clean, f"word {index} holds {ram.word(index):#09x} after scrubbing, not {clean:#09x}"

    # COUNT STOPS
    await env.write(SCRUB_PERIOD, SCRUB_FAST)
    await env.cycles(SCRUB_WORDS * SCRUB_FAST + 64)
    await env.write(SCRUB_PERIOD, 0)
    await traffic.run(400, headers=[LOGICAL_FIRST + index for index in flipped])
    stats = await env.finish()
    assert stats["exact"] == env.board.stats["expected"], stats
    final = await env.read(ECC_CORRECTED)
    await env.check_registers(ECC_REGISTERS + [ECC_LAST_INDEX])
    await env.check_irq()
    env.log.info("scrubbing at period %d counted %d repairs, last index %d; the count then stayed at %d",
                 SCRUB_FAST, scrubbed - before, last, final)
    assert scrubbed - before == len(flipped) and final == scrubbed, (before, scrubbed, final)


@cocotb.test()
async def test_double_bit_errors(dut):
    """Double-bit errors drop the packet at its input, count, interrupt, and fail configuration reads."""
    env = Env(dut, seed=1502, watchdog=80_000, **build_options())
    await env.start()
    await check_build(env)
    ram = TableRam(dut)
    rng = env.rng
    await env.write(SCRUB_PERIOD, 0)
    headers = await table_setup(env, 12)
    traffic = Traffic(env, headers)
    env.backpressure(ready=0.85, gap=0.1)

    # ERRORS UNDER TRAFFIC
    victims = rng.sample(headers, 3)
    marks = {}
    for header in victims:
        traffic.top_up()
        await env.cycles(rng.randint(20, 60))
        bits = rng.sample(range(STORED_BITS), 2)
        await inject(env, ram, header, bits)
        marks[header] = len(env.rx_log)
        env.log.info("header %d: bits %s flipped", header, sorted(bits))
    await traffic.run(600)
    stats = await env.finish()
    assert stats["exact"] == env.board.stats["expected"] > 200, stats
    dropped = sum(1 for header, mark in marks.items() for _, chars, _, _ in env.rx_log[mark:] if chars[0] == header)
    uncorrectable = await env.read(ECC_UNCORRECTABLE)
    env.log.info("%d packets met a double-bit error, ECC_UNCORRECTABLE reads %d", dropped, uncorrectable)
    assert uncorrectable == dropped > 10, (uncorrectable, dropped)
    await env.check_registers(ECC_REGISTERS)

    # INTERRUPT
    await env.check_irq()
    assert not env.model.irq
    await env.write(IRQ_ENABLE, 1 << IRQ_UNCORRECTABLE)
    await env.check_irq()
    assert env.model.irq

    # ONE PACKET, ENDED AT ITS INPUT
    victim = victims[0]
    source = rng.randint(1, 16)
    sent = sum(codec.tx_count for codec in env.bank.ports.values())
    item = env.send(source, [victim, *payload(rng, 30, 30), EOP])
    env.send(source, [rng.randint(1, 16), 0x5A, source, EOP])
    await env.finish()
    moved = sum(codec.tx_count for codec in env.bank.ports.values()) - sent
    assert item.end_cycle is not None and moved == 3, (item.end_cycle, moved)
    await env.check_registers(ECC_REGISTERS + [ECC_LAST_INDEX])

    # CONFIGURATION READS
    reply_ports = rng.sample(list(LINKS), len(victims))
    for header, port in zip(victims, reply_ports):
        await env.read(table_address(header))
        env.send(rng.randint(1, 16), command([port], OP_READ, table_address(header)))
        await env.drain(quiet=16)
    stats = await env.finish()
    assert stats["exact"] == env.board.stats["expected"], stats
    statuses = [env.tx_log[port][-1].chars[0] for port in reply_ports]
    assert statuses == [STATUS_UNCORRECTABLE] * len(victims), statuses
    await env.check_registers(ECC_REGISTERS + [ECC_LAST_INDEX])

    # A WRITE REPAIRS
    for header in victims:
        await env.set_entry(header, rng.sample(list(LINKS), 2), delete=True)
    counted = env.model.reg_read(ECC_UNCORRECTABLE)[0]
    await traffic.run(300, headers=victims)
    stats = await env.finish()
    assert stats["exact"] == env.board.stats["expected"], stats
    await env.check_registers(ECC_REGISTERS)
    assert env.model.reg_read(ECC_UNCORRECTABLE)[0] == counted

    # CLEARING
    await env.write(ECC_UNCORRECTABLE, 0)
    await env.write(IRQ_STATUS, 1 << IRQ_UNCORRECTABLE)
    await env.check_registers(ECC_REGISTERS)
    await env.check_irq()
    assert not env.model.irq
