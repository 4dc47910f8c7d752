import cocotb
from cocotb.triggers import FallingEdge

from edac_env import EdacEnv, value_steps
from edac_model import (
    CTRL, CTRL_INIT_START, CTRL_SCRUB_EN, CTRL_WB_EN, IRQ_ENABLE, IRQ_INIT_DONE, IRQ_STATUS, SCRUB_PERIOD, STATUS,
    STATUS_INIT_BUSY, STATUS_WB_SHIFT, WB_CANCELLED, WB_WRITTEN, Request,
)

INIT_DONE = 1 << IRQ_INIT_DONE


async def wait_write_back(env, bank, limit=40):
    for _ in range(limit):
        if await env.read(STATUS) >> STATUS_WB_SHIFT + bank & 1:
            return
    raise AssertionError(f"no write-back waiting in bank {bank}")


@cocotb.test()
async def test_init_with_write_back_waiting(dut):
    """A read finds a single-bit error and its write-back waits behind full-rate reads of its
    bank. Software starts the init sweep, with a write of the word or a read of another word
    taken in the setup cycle of the start. That request is served from the old memory, the
    write-back is cancelled, and after the sweep the word reads 0 and stays 0 past the
    write-back bound."""
    env = EdacEnv(dut, seed=801, watchdog=80_000)
    await env.start()
    rng = env.rng
    config = env.config
    await env.write(CTRL, CTRL_WB_EN)
    for round_index in range(3):
        target = config.address(0, 50 + round_index)
        other = config.address(0, 60 + round_index)
        env.send(Request(True, target, rng.getrandbits(32)))
        env.send(Request(True, other, rng.getrandbits(32)))
        await env.drain()
        await FallingEdge(dut.clk)
        env.memory.flip_bits(target, rng.randrange(39))
        start = env.edge + 3
        setup = start + 40
        env.send(Request(False, target), at=start)
        for index in range(setup - start - 1):
            env.send(Request(False, config.address(0, 400 + index)))

        # the start is performed at edge `setup`, and requests taken up to it are served first
        # round 0 cancels the write-back by a host write taken in the setup cycle, the others
        # leave it to the start
        if round_index == 0:
            env.send(Request(True, target, 0xC0DE_0000), at=setup)
        env.send(Request(False, other), at=setup)
        env.write_at(setup, CTRL, CTRL_INIT_START | CTRL_WB_EN)
        await env.until_edge(start + 12)
        written = await env.read(WB_WRITTEN)
        await wait_write_back(env, 0, limit=5)
        await env.until_edge(setup + 2)
        assert env.model.init_busy, f"no init start at edge {setup}"
        await env.wait_init()
        late = [expect for expect in env.expects if expect.taken > setup and expect.taken < env.model.init_end]
        assert not late, f"requests taken during the init sweep: {late[:2]}"
        assert await env.read(WB_WRITTEN) == written, "the waiting write-back was written"
        cancelled = await env.read(WB_CANCELLED)
        env.log.info("round %d: start at edge %d, WB_CANCELLED %d", round_index, setup, cancelled)
        assert cancelled == round_index + 1, f"WB_CANCELLED {cancelled} after {round_index + 1} starts " \
            "with a write-back waiting"

        reads = [env.send(Request(False, addr)) for addr in (target, other)]
        await env.drain()
        await env.cycles(config.wb_bound + 10)
        for item in reads:
            assert item.expect.rdata == 0 and not item.expect.error and not item.expect.corrected, \
                f"{item.request} after the sweep: {item.expect}"
        env.check_memory([target, other])
    await env.finish()


@cocotb.test()
async def test_init_with_partial_writes_in_flight(dut):
    """Partial writes, with a single-bit error in their old words, and reads of the same words are
    in flight when the sweep is started. They complete from the old memory, their merged words
    do not outlive the sweep, and every word reads 0 after it."""
    env = EdacEnv(dut, seed=802, watchdog=80_000)
    await env.start()
    rng = env.rng
    config = env.config
    await env.write(CTRL, CTRL_WB_EN)
    words = [config.address(bank, 90 + k) for bank in range(config.banks) for k in range(3)]
    for round_index in range(4):
        for addr in words:
            env.send(Request(True, addr, rng.getrandbits(32)))
        await env.drain()
        await FallingEdge(dut.clk)
        for addr in rng.sample(words, 3):
            env.memory.flip_bits(addr, rng.randrange(39))
        start = env.edge + 3
        for index in range(12):
            addr = words[index % len(words)]
            if index % 2:
                env.send(Request(True, addr, rng.getrandbits(32), rng.choice([1, 2, 4, 8, 5])), at=start)
            else:
                env.send(Request(False, addr), at=start)
        env.backpressure(rsp_ready=0.5)
        env.write_at(start + rng.randrange(2, 10), CTRL, CTRL_INIT_START | CTRL_WB_EN)
        await env.until(lambda: env.model.init_busy, limit=40)
        await env.cycles(2)
        env.backpressure(rsp_ready=1.0)
        await env.wait_init()
        await env.drain()
        for addr in words:
            env.send(Request(False, addr))
        await env.drain()
        await env.cycles(config.wb_bound + 10)
        env.check_memory(words)
    await env.finish()


@cocotb.test()
async def test_init_with_scrub_reads(dut):
    """The scrubber reads at full rate over words with single-bit errors while software starts
    the sweep at random times. No write-back of a scrub read is written after the sweep, so
    every word holds the init word afterwards."""
    env = EdacEnv(dut, seed=803, watchdog=200_000)
    await env.start()
    rng = env.rng
    config = env.config
    await env.write(SCRUB_PERIOD, 1)
    for round_index in range(4):
        await FallingEdge(dut.clk)
        flipped = rng.sample(range(config.words), 200)
        for addr in flipped:
            env.memory.write_raw(addr, env.memory.read(addr) ^ 1 << rng.randrange(39))
        await env.write(CTRL, CTRL_WB_EN | CTRL_SCRUB_EN)
        await env.cycles(rng.randrange(50, 400))
        await env.write(CTRL, CTRL_INIT_START | CTRL_WB_EN)
        await env.wait_init()
        await env.cycles(config.wb_bound + 10)
        env.check_memory()
        env.log.info("round %d: 200 words upset, sweep started mid-scrub, every word clean after it", round_index)


def init_done_steps(samples, first=0):
    """Changes of IRQ_STATUS bit 4 in polled samples, as value_steps() gives them."""
    return value_steps([(edge, value & INIT_DONE) for edge, value in samples], first)


@cocotb.test()
async def test_init_done_interrupt(dut):
    """IRQ_STATUS bit 4 is clear during the sweep after reset and set at the edge INIT_BUSY falls.
    A write of 1 clears it, and writes of the other bits leave it. It stays clear until a sweep
    started by software ends, which sets it again. irq_o is enabled for this bit alone, so the
    loop checks the pin against the model in every cycle."""
    env = EdacEnv(dut, seed=804, watchdog=20_000)
    await env.start(wait_init=False)
    config = env.config
    model = env.model
    await env.write(IRQ_ENABLE, INIT_DONE)

    # SWEEP AFTER RESET
    end = env.release + config.bank_words - 1
    assert model.init_end == end, f"the model ends the reset sweep at edge {model.init_end}, not r + BankWords - 1"
    samples = await env.poll(IRQ_STATUS, 30)
    assert all(not value & INIT_DONE for _, value in samples), f"bit 4 set during the sweep: {samples[:3]}"
    await env.until_edge(end - 20)
    samples = await env.poll(IRQ_STATUS, 40)
    steps = init_done_steps(samples)
    assert len(steps) == 1 and steps[0][2] == INIT_DONE, f"bit 4 around the end of the sweep: {steps}"
    early, late, _ = steps[0]
    assert early <= end <= late, f"bit 4 set between edges {early} and {late}, INIT_BUSY falls at edge {end}"
    assert model.irq_status & INIT_DONE, "the model has bit 4 clear after the reset sweep"

    # CLEARED ONLY BY BIT 4
    await env.write(IRQ_STATUS, ~INIT_DONE & 0xFFFF_FFFF)
    assert await env.read(IRQ_STATUS) & INIT_DONE, "a write of 0 to bit 4 cleared it"
    await env.write(IRQ_STATUS, INIT_DONE)
    assert not model.irq_status & INIT_DONE, "the model keeps bit 4 after a write of 1"
    samples = await env.poll(IRQ_STATUS, 200)
    assert all(not value & INIT_DONE for _, value in samples), "bit 4 set again with no sweep running"

    # SWEEP STARTED BY SOFTWARE
    await env.write(CTRL, CTRL_INIT_START | CTRL_WB_EN)
    assert model.init_busy, "the model did not start the sweep"
    start = env.edge
    samples = await env.poll(IRQ_STATUS, 30)
    assert await env.read(STATUS) & STATUS_INIT_BUSY, "INIT_BUSY clear after the start"
    await env.until_edge(start + config.bank_words - 20)
    await env.poll(IRQ_STATUS, 60, samples)
    steps = init_done_steps(samples)
    assert len(steps) == 1 and steps[0][2] == INIT_DONE, f"bit 4 around the end of the started sweep: {steps}"
    assert not model.init_busy, "the model did not end the started sweep"
    early, late, _ = steps[0]
    assert early <= model.init_end <= late, \
        f"bit 4 set between edges {early} and {late}, the started sweep ended at edge {model.init_end}"
    assert model.irq_status & INIT_DONE, "the model has bit 4 clear after the started sweep"
    assert not await env.read(STATUS) & STATUS_INIT_BUSY, "INIT_BUSY still set after the sweep"
    env.log.info("bit 4 set at edge %d after reset and at edge %d after the start at edge %d", end,
                 model.init_end, start)
    await env.finish()
