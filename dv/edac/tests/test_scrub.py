import cocotb

from edac_agents import random_request
from edac_env import EdacEnv, value_steps
from edac_model import (
    CORRECTED_SCRUB, CTRL, CTRL_SCRUB_EN, CTRL_WB_EN, ERROR_LOG, SCRUB_PERIOD, SCRUB_POSITION, SWEEPS, UNCORRECTABLE,
    WB_WRITTEN,
)

# cycles between a scrubber change and its first scrub read that the position may show, beyond the period
SLACK = 4


def reads_between(first, last, config):
    """Scrub reads from state (position, sweeps) `first` to `last`."""
    return (last[1] - first[1]) * config.words + last[0] - first[0]


async def state(env):
    """(SCRUB_POSITION, SWEEPS, edge of the position read)."""
    position = await env.read(SCRUB_POSITION)
    edge = env.apb_records[-1].setup
    sweeps = await env.read(SWEEPS)
    if await env.read(SCRUB_POSITION) != position:
        position = await env.read(SCRUB_POSITION)
        edge = env.apb_records[-1].setup
        sweeps = await env.read(SWEEPS)
    return position, sweeps, edge


@cocotb.test()
async def test_sweeps(dut):
    """With the host idle a full sweep takes Banks x BankWords x SCRUB_PERIOD cycles, SWEEPS counts
    the reads of the last word, and every single-bit error is written back and every double-bit
    error logged by the scrubber."""
    env = EdacEnv(dut, seed=501, watchdog=120_000)
    await env.start()
    config = env.config
    rng = env.rng
    await env.write(CTRL, CTRL_WB_EN)
    await env.check_registers([SCRUB_POSITION, SWEEPS])

    singles = [index * 331 % config.words for index in range(1, 9)]
    double = 2500 % config.words
    for addr in singles:
        env.memory.flip_bits(addr, rng.randrange(39))
    env.memory.flip_bits(double, 3, 36)

    period = 2
    await env.write(SCRUB_PERIOD, period)
    stopped = await state(env)
    await env.write(CTRL, CTRL_WB_EN | CTRL_SCRUB_EN)
    first = await state(env)
    await env.cycles(2 * config.words * period + 100)
    await env.write(CTRL, CTRL_WB_EN)
    await env.cycles(4)
    last = await state(env)
    reads = reads_between(first, last, config)
    cycles = last[2] - first[2]
    env.log.info("%d scrub reads in %d cycles at period %d, %d sweeps", reads, cycles, period, last[1] - first[1])
    assert abs(reads - cycles / period) <= SLACK, f"{reads} scrub reads in {cycles} cycles at period {period}"
    assert last[1] - first[1] >= 2

    # every word was read at least once, and the double-bit error counts at every pass
    total = reads_between(stopped, last, config)
    passes = sum((stopped[0] + index) % config.words == double for index in range(total))
    env.log.info("%d scrub reads while enabled, %d over the double-bit error", total, passes)
    assert total >= config.words
    for addr in singles:
        env.scrub_seen(addr)
    for _ in range(passes):
        env.scrub_seen(double)
    await env.settle()
    await env.check_registers([CORRECTED_SCRUB, UNCORRECTABLE, WB_WRITTEN])
    log = await env.read(ERROR_LOG)
    env.log.info("ERROR_LOG %#010x after %d scrub passes over %#06x", log, passes, double)
    await env.cycles(2)  # the cover module sees the read only once its last edge is simulated
    for addr in singles:
        assert env.memory.read(addr) == env.memory.codeword(addr), f"word {addr:#06x} not repaired"


@cocotb.test()
async def test_period_mid_sweep(dut):
    """SCRUB_PERIOD written mid-sweep takes effect at once and the sweep goes on from its position;
    a new period that the count already reaches raises the next read in the next cycle."""
    env = EdacEnv(dut, seed=502, watchdog=60_000)
    await env.start()
    config = env.config
    samples = []
    for period in (20, 7, 33):
        await env.write(SCRUB_PERIOD, period)
        changed = env.apb_records[-1].setup
        start = env.edge
        await env.poll(SCRUB_POSITION, 12 * period, samples)
        steps = value_steps(samples, start)
        positions = [step[2] for step in steps]
        assert all((later - earlier) % config.words == 1 for earlier, later in zip(positions, positions[1:])), \
            f"position did not step by one: {positions}"
        gaps = [later[0] - earlier[1] for earlier, later in zip(steps[1:], steps[2:])]
        spans = [later[1] - earlier[0] for earlier, later in zip(steps[1:], steps[2:])]
        assert all(low <= period <= high for low, high in zip(gaps, spans)), \
            f"period {period}: scrub steps {steps}"
        env.log.info("period %d written at edge %d: %d steps, positions %s..%s", period, changed, len(steps),
                     hex(positions[0]), hex(positions[-1]))

    # a shorter period that the count already reaches
    await env.write(SCRUB_PERIOD, 400)
    await env.poll(SCRUB_POSITION, 450, samples)
    last_step = value_steps(samples)[-1]
    write_edge = last_step[1] + 250
    await env.until_edge(write_edge - 3)
    env.write_at(write_edge, SCRUB_PERIOD, 100)
    start = env.edge
    await env.poll(SCRUB_POSITION, 40, samples)
    steps = value_steps(samples, start)
    assert steps, "no scrub read after the period fell below the count"
    assert steps[0][0] <= write_edge + SLACK, \
        f"period cut to 100 at edge {write_edge}, {250} cycles after a read: next read at {steps[0][:2]}"
    await env.finish()


@cocotb.test()
async def test_stop_and_position(dut):
    """SCRUB_EN 0 and SCRUB_PERIOD 0 stop the scrubber and keep SCRUB_POSITION; a restart goes on
    from the kept position a full period later; host traffic meanwhile is served."""
    env = EdacEnv(dut, seed=503, watchdog=60_000)
    await env.start()
    rng = env.rng
    period = 30
    await env.write(SCRUB_PERIOD, period)
    for stop, resume in (((CTRL, CTRL_WB_EN), (CTRL, CTRL_WB_EN | CTRL_SCRUB_EN)),
                         ((SCRUB_PERIOD, 0), (SCRUB_PERIOD, period))):
        await env.poll(SCRUB_POSITION, 5 * period)
        await env.write(*stop)
        kept = await env.read(SCRUB_POSITION)
        for _ in range(200):
            env.send(random_request(rng, env.config))
        samples = await env.poll(SCRUB_POSITION, 20 * period)
        await env.drain()
        assert {value for _, value in samples} == {kept}, f"position moved while stopped: {samples[:4]}.."
        await env.write(*resume)
        resumed = env.apb_records[-1].setup
        samples = await env.poll(SCRUB_POSITION, 3 * period)
        steps = value_steps(samples)
        assert steps and steps[0][2] == (kept + 1) % env.config.words, f"restart from {kept}: steps {steps[:2]}"
        assert resumed + period - SLACK <= steps[0][1] and steps[0][0] <= resumed + period + SLACK, \
            f"restart at edge {resumed}, first scrub read at {steps[0][:2]}, period {period}"
        env.log.info("stopped by %#05x at %#06x, restarted at edge %d, first read at %s", stop[0], kept, resumed,
                     steps[0][:2])
    await env.finish()
