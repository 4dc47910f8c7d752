import cocotb

from edac_agents import random_request
from edac_env import EdacEnv
from edac_model import (
    BUILD, COUNT_MAX, COUNTERS, CORRECTED_HOST, CTRL, CTRL_WB_EN, ERROR_LOG, ID, INJECT_ARM, INJECT_CHECK,
    INJECT_DATA, IRQ_CORRECTED, IRQ_ENABLE, IRQ_MASK, IRQ_STATUS, LOG_VALID, REGISTERS, RO, SCRUB_PERIOD,
    SCRUB_POSITION, STATUS, UNCORRECTABLE, WB_CANCELLED, WB_SKIPPED, WB_WRITTEN, Request,
)

MAPPED = sorted(REGISTERS)
UNMAPPED = [0x030, 0x034, 0x038, 0x03C, 0x06C, 0x070, 0x0FC, 0x100, 0x400, 0x800, 0xFFC]
READ_ONLY = [addr for addr, spec in REGISTERS.items() if spec[1] == RO]
WRITABLE = [CTRL, SCRUB_PERIOD, INJECT_DATA, INJECT_CHECK, IRQ_ENABLE]


@cocotb.test()
async def test_reset_values_and_map(dut):
    """Every register at its reset value, BUILD as compiled, paddr[1:0] ignored, unmapped addresses
    read 0 with PSLVERR, writes to read-only registers ignored."""
    env = EdacEnv(dut, seed=301, watchdog=12_000)
    await env.start()
    await env.check_registers(MAPPED + UNMAPPED)
    for addr in (ID, CTRL, BUILD, SCRUB_PERIOD):
        for low in (1, 2, 3):
            await env.read(addr | low)
    for addr in UNMAPPED:
        assert await env.write(addr, 0xFFFF_FFFF) is True
    for addr in READ_ONLY:
        await env.write(addr, 0xFFFF_FFFF)
    await env.check_registers(MAPPED)
    writes = sum(record.write for record in env.apb_records)
    env.log.info("%d APB transfers (%d writes), every one without a wait state", len(env.apb_records), writes)


@cocotb.test()
async def test_read_write_and_lanes(dut):
    """Writable fields with random data and strobes, W1C of IRQ_STATUS by lane, INIT_START reads 0,
    INJECT_ARM set and cleared by software."""
    env = EdacEnv(dut, seed=302, watchdog=40_000)
    await env.start()
    rng = env.rng
    await env.write(CTRL, 0x1, strb=0x1)
    for _ in range(80):
        addr = rng.choice(WRITABLE)
        data = rng.getrandbits(32)
        if addr == CTRL:
            data &= ~0x100  # the init start has its own test below
        await env.write(addr, data, strb=rng.randrange(16))
        await env.read(addr)
    for value, strb in ((1, 0x1), (0, 0x1), (1, 0x2), (1, 0xF), (0, 0xE), (0, 0x1)):
        await env.write(INJECT_ARM, value, strb=strb)
        await env.read(INJECT_ARM)

    # IRQ_STATUS bit 4 from the reset sweep, cleared only through lane 0
    await env.read(IRQ_STATUS)
    await env.write(IRQ_STATUS, IRQ_MASK, strb=0xE)
    await env.read(IRQ_STATUS)
    await env.write(IRQ_STATUS, IRQ_MASK, strb=0x1)
    await env.read(IRQ_STATUS)

    # INIT_START needs lane 1, reads 0, and sets INIT_BUSY
    await env.write(CTRL, 0x103, strb=0x1)
    await env.check_registers([CTRL, STATUS])
    await env.write(CTRL, 0x103, strb=0x2)
    await env.check_registers([CTRL, STATUS])
    await env.wait_init()
    await env.check_registers([CTRL, STATUS, IRQ_STATUS])


async def corrected_word(env, addr):
    """Leave a single-bit error in `addr` that neither a write-back nor the scrubber repairs."""
    await env.write(CTRL, 0x0)
    env.memory.flip_bits(addr, 7)
    await env.cycles(1)


@cocotb.test()
async def test_counters_saturate_and_clear(dut):
    """CORRECTED_HOST saturates at 0xFFFF, a write with PSTRB 0 keeps it, any strobe clears it,
    ERROR_LOG clears by bit 31 in lane 3, and a clear, a W1C and a log clear in the decode cycle
    of an event leave the event."""
    env = EdacEnv(dut, seed=303, watchdog=160_000)
    await env.start()
    addr = 5
    await corrected_word(env, addr)
    for _ in range(COUNT_MAX + 3):
        env.send(Request(False, addr))
    await env.drain()
    await env.check_registers([CORRECTED_HOST, ERROR_LOG, IRQ_STATUS])
    await env.write(CORRECTED_HOST, 0, strb=0)
    await env.read(CORRECTED_HOST)

    # the log clears only with bit 31 written through lane 3
    for strb in (0x7, 0x0, 0x8):
        await env.write(ERROR_LOG, LOG_VALID, strb=strb)
        await env.check_registers([ERROR_LOG, STATUS])
    env.send(Request(False, addr))
    await env.drain()
    await env.write(ERROR_LOG, 0x7FFF_FFFF)
    await env.check_registers([ERROR_LOG, STATUS])
    for strb in (0x1, 0x2, 0x4, 0x8):
        env.send(Request(False, addr))
        await env.drain()
        await env.write(CORRECTED_HOST, 0, strb=strb)
        await env.read(CORRECTED_HOST)

    # a read taken at edge n decodes at edge n + 2, so the clears are performed at that edge
    for target, data in ((CORRECTED_HOST, 0), (IRQ_STATUS, 1 << IRQ_CORRECTED), (ERROR_LOG, LOG_VALID)):
        await env.drain()
        start = env.edge + 4
        item = env.send(Request(False, addr), at=start)
        await env.until(lambda: item.taken is not None, limit=10)
        assert item.taken == start, f"read taken at edge {item.taken}, offered for {start}"
        env.write_at(item.taken + 2, target, data)
        await env.drain()
        await env.apb.wait()
        assert item.expect.seen == item.taken + 2, f"decode seen at edge {item.expect.seen}"
        await env.check_registers([CORRECTED_HOST, IRQ_STATUS, ERROR_LOG])
    await env.check_irq()


@cocotb.test()
async def test_apb_races_host_traffic(dut):
    """Register reads and writes of every kind while random host traffic runs with backpressure."""
    env = EdacEnv(dut, seed=304, watchdog=60_000)
    await env.start()
    rng = env.rng
    env.backpressure(rsp_ready=0.7, req_gap=0.2)
    await env.write(CTRL, CTRL_WB_EN | 1)
    for _ in range(600):
        env.send(random_request(rng, env.config, past=0.05))
    safe_reads = [addr for addr in MAPPED if addr not in (SCRUB_POSITION,)] + UNMAPPED[:3]
    while env.host.busy:
        pick = rng.random()
        if pick < 0.6:
            await env.read(rng.choice(safe_reads))
        elif pick < 0.8:
            await env.write(rng.choice([SCRUB_PERIOD, IRQ_ENABLE, INJECT_DATA, INJECT_CHECK]),
                            rng.getrandbits(32), strb=rng.randrange(16))
        elif pick < 0.9:
            await env.write(rng.choice([c for c in COUNTERS if c not in (UNCORRECTABLE,)]), 0, strb=rng.randrange(16))
        else:
            await env.write(CTRL, rng.choice([0x1, 0x3, 0x2, 0x0]), strb=0x1)
    await env.finish()
    await env.check_registers(MAPPED)


@cocotb.test()
async def test_injection_and_partial_errors(dut):
    """Injection on a full and on a partial write, partial writes over single and double errors,
    and a write-back cancelled by a write to its word, each against the model and the stored word."""
    env = EdacEnv(dut, seed=305, watchdog=20_000)
    await env.start()
    rng = env.rng
    config = env.config
    words = [config.address(index % config.banks, 100 + index) for index in range(8)]

    # INJECTION
    for addr, data_mask, check_mask, strb in ((words[0], 1 << 9, 0, 0xF), (words[1], 0b11 << 20, 0, 0xF),
                                               (words[2], 0, 1 << 3, 0x5), (words[3], 1 << 30, 1 << 6, 0x2)):
        await env.write(INJECT_DATA, data_mask)
        await env.write(INJECT_CHECK, check_mask)
        await env.write(INJECT_ARM, 1)
        env.send(Request(True, addr, rng.getrandbits(32), strb))
        await env.drain()
        await env.check_registers([INJECT_ARM])
        env.send(Request(False, addr))
        await env.drain()

    # PARTIAL WRITES OVER STORED ERRORS
    await env.write(CTRL, 0)
    env.memory.flip_bits(words[4], rng.randrange(39))
    env.memory.flip_bits(words[5], 4, 33)
    env.send(Request(True, words[4], rng.getrandbits(32), 0x9))
    env.send(Request(True, words[5], rng.getrandbits(32), 0x3))
    env.send(Request(False, words[5]))
    await env.drain()

    # WRITE-BACK CANCELLED
    await env.write(CTRL, CTRL_WB_EN)
    env.memory.flip_bits(words[6], rng.randrange(39))
    start = env.edge + 3
    read = env.send(Request(False, words[6]), at=start)
    env.send(Request(True, words[6], rng.getrandbits(32)), at=start + 1)
    await env.drain()
    assert read.expect.corrected == 1
    cancelled = await env.read(WB_CANCELLED)
    assert cancelled == 1, f"WB_CANCELLED reads {cancelled} after a write issued in the decode cycle of the read"
    await env.finish()


async def saturate(env, addresses, rounds, flips):
    """Read `addresses` back to back for `rounds` rounds, flipping `flips` bits in each word that
    the model holds clean before every round."""
    for _ in range(rounds):
        await env.settle()
        for addr in addresses:
            if not env.model.word(addr).flips:
                env.memory.flip_bits(addr, *env.rng.sample(range(39), flips))
        for addr in addresses:
            env.send(Request(False, addr))
        await env.drain()


@cocotb.test()
async def test_error_counters_saturate(dut):
    """UNCORRECTABLE and WB_SKIPPED saturate at 0xFFFF under back-to-back reads of double-bit and
    single-bit errors."""
    env = EdacEnv(dut, seed=306, watchdog=400_000)
    await env.start()
    config = env.config
    await env.write(CTRL, 0)
    await saturate(env, [config.address(0, 9)] * 4096, 17, 2)
    await env.check_registers([UNCORRECTABLE])

    await env.write(CTRL, CTRL_WB_EN)
    bank = [config.address(0, index) for index in range(config.bank_words)]
    await saturate(env, bank, -(-(COUNT_MAX + 2) // (config.bank_words - 40)), 1)
    await env.check_registers([WB_SKIPPED, WB_WRITTEN])
    await env.finish()
