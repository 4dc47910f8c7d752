import cocotb
from cocotb.triggers import FallingEdge

from edac_env import EdacEnv
from edac_model import (
    CTRL, CTRL_INIT_START, CTRL_SCRUB_EN, CTRL_WB_EN, SCRUB_PERIOD, STATUS, STATUS_WB_SHIFT, WB_CANCELLED,
    WB_WRITTEN, Request,
)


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
