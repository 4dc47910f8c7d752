import cocotb

from edac_agents import random_request
from edac_env import EdacEnv
from edac_model import (
    CTRL, CTRL_INIT_START, CTRL_SCRUB_EN, CTRL_WB_EN, ID, INJECT_ARM, INJECT_CHECK, INJECT_DATA, IRQ_ENABLE, REGISTERS,
    REQ_ENTRIES, RSP_ENTRIES, SCRUB_PERIOD, SCRUB_POSITION, STATUS, STATUS_WB_SHIFT, WB_CANCELLED, Request,
)

MAPPED = sorted(REGISTERS)


async def dirty(env):
    """Leave the writable registers away from their reset values."""
    rng = env.rng
    await env.write(SCRUB_PERIOD, rng.randrange(2, 40))
    await env.write(IRQ_ENABLE, rng.randrange(1, 32))
    await env.write(INJECT_DATA, rng.getrandbits(32))
    await env.write(INJECT_CHECK, rng.getrandbits(7))
    await env.write(CTRL, rng.choice([0, CTRL_SCRUB_EN, CTRL_WB_EN]))


def fill_random(env):
    """Random bits in every stored word, as a macro holds them before the init sweep."""
    for addr in range(env.config.words):
        env.memory.write_raw(addr, env.rng.getrandbits(39))


async def works_normally(env, count=300):
    """Reset values of every register, every word reading 0, then random traffic against the model."""
    await env.check_registers(MAPPED)
    env.check_memory()
    for _ in range(count):
        env.send(random_request(env.rng, env.config))
    await env.drain()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A reset alone in the middle of traffic with backpressure drops every request and response,
    returns every register to its reset value and sweeps the memory to zero."""
    env = EdacEnv(dut, seed=401, watchdog=120_000)
    await env.start()
    rng = env.rng
    for round_index in range(4):
        await dirty(env)
        env.backpressure(rsp_ready=rng.choice([0.3, 0.7, 1.0]), req_gap=rng.choice([0.0, 0.3]))
        for _ in range(400):
            env.send(random_request(rng, env.config))
        await env.cycles(rng.randrange(20, 300))
        if round_index == 2:
            await env.write(INJECT_ARM, 1)
        taken, answered = len(env.takes), len(env.rsp_takes)
        await env.reset(cycles=rng.randint(1, 6))
        env.log.info("reset after %d takes and %d responses, %d dropped", taken, answered, taken - answered)
        env.backpressure(rsp_ready=1.0, req_gap=0.0)
        await works_normally(env)
    await env.finish()


async def first_cycle_accesses(env, kind, addr, request):
    """Reset, set up an APB access in the first cycle after it and offer a host request from the
    first edge with rst_n high. Returns (APB record, host item, r)."""
    count = len(env.apb_records)

    def first_access():
        error = env.model.reg_read(addr)[1]
        if kind == "write":
            env.apb.write_nowait(addr, env.rng.getrandbits(32), error_expected=error)
        else:
            env.apb.read_nowait(addr, error_expected=error)

    env.on_release.append(first_access)
    item = None

    def first_request():
        nonlocal item
        item = env.send(request, at=env.release)

    env.on_release.append(first_request)
    r = await env.reset(cycles=env.rng.randint(1, 5), wait_init=False)
    await env.apb.wait()
    await env.drain(stuck=env.config.bank_words + 200)
    record = env.apb_records[count]
    assert record.setup == r + 1, f"APB transfer performed at edge {record.setup}, r = {r}"
    assert item.taken == r + env.config.bank_words, f"first request taken at r + {item.taken - r}"
    return record, item, r


@cocotb.test()
async def test_first_cycle_after_reset(dut):
    """An APB access set up in the first cycle after reset completes without a wait state, and a
    host request offered from edge r is taken at r + BankWords, in mid-traffic too."""
    env = EdacEnv(dut, seed=402, watchdog=60_000)
    await env.start()
    rng = env.rng
    cases = [("read", ID), ("read", STATUS), ("write", SCRUB_PERIOD), ("write", IRQ_ENABLE), ("read", CTRL),
             ("write", CTRL), ("read", SCRUB_POSITION), ("write", 0x100)]
    for kind, addr in cases:
        await dirty(env)
        for _ in range(50):
            env.send(random_request(rng, env.config))
        await env.cycles(rng.randrange(5, 60))
        request = Request(rng.random() < 0.5, rng.randrange(env.config.words), rng.getrandbits(32))
        record, item, r = await first_cycle_accesses(env, kind, addr, request)
        env.log.info("%s of %#05x performed at r + 1, first request taken at r + %d", kind, addr, item.taken - r)
        await env.check_registers([addr & 0xFFC] if addr in REGISTERS else [])
    await works_normally(env)
    await env.finish()


@cocotb.test()
async def test_random_initial_state(dut):
    """From random flop values (as the simulator options of this module set them) and random bits
    in every stored word, the first reset brings every register to its reset value and the init
    sweep leaves every word reading 0 without error."""
    env = EdacEnv(dut, seed=403, watchdog=40_000)
    started = []
    env.on_release.append(lambda: started.append(env.edge))
    await env.start(wait_init=False)
    fill_random(env)
    await env.wait_init()
    await env.cycles(2)
    await works_normally(env, count=600)
    for _ in range(3):
        fill_random(env)
        env.send(random_request(env.rng, env.config), at=env.edge + 2)
        await env.reset(cycles=env.rng.randint(1, 4))
        await works_normally(env, count=100)
    await env.finish()


async def hold_responses(env, count):
    """Stop taking responses and offer `count` reads, until six are taken. Returns their items."""
    env.sink.ready_fn = lambda edge: False
    items = [env.send(Request(False, env.rng.randrange(env.config.words))) for _ in range(count)]
    await env.until(lambda: len(env.model.queue) >= REQ_ENTRIES + RSP_ENTRIES, limit=50)
    await env.cycles(4)
    return items


@cocotb.test()
async def test_reset_cases(dut):
    """A reset while idle, during the init sweep after reset and during the drain of a software
    start each give the reset values and a clean sweep."""
    env = EdacEnv(dut, seed=404, watchdog=60_000)
    await env.start()
    rng = env.rng
    config = env.config

    # IDLE
    await dirty(env)
    await env.drain()
    await env.reset(cycles=rng.randint(1, 4))
    await works_normally(env, count=60)

    # INIT SWEEP
    r = await env.reset(cycles=2, wait_init=False)
    await env.until_edge(r + config.bank_words // 2)
    await env.reset(cycles=rng.randint(1, 4))
    await works_normally(env, count=60)

    # DRAIN OF A SOFTWARE START
    await env.drain()
    await hold_responses(env, 8)
    await env.write(CTRL, CTRL_INIT_START | CTRL_WB_EN | CTRL_SCRUB_EN)
    await env.cycles(6)
    assert len(env.model.queue) > RSP_ENTRIES, "the drain ended before the reset"
    env.sink.ready_fn = None
    await env.reset(cycles=rng.randint(1, 4))
    await works_normally(env, count=60)
    await env.finish()


@cocotb.test()
async def test_init_start_mid_traffic(dut):
    """A software start while a write-back waits behind full-rate reads, and one while the host
    holds its responses: requests taken before it are served from the old memory, the waiting
    write-back is written or cancelled, and every word reads 0 after the sweep."""
    env = EdacEnv(dut, seed=405, watchdog=60_000)
    await env.start()
    rng = env.rng
    config = env.config
    await env.write(CTRL, CTRL_WB_EN)
    for _ in range(40):
        env.send(Request(True, rng.randrange(config.words), rng.getrandbits(32)))
    await env.drain()

    # WRITE-BACK WAITING
    target = config.address(0, 77)
    env.memory.flip_bits(target, rng.randrange(39))
    start = env.edge + 2
    env.send(Request(False, target), at=start)
    for index in range(120):
        env.send(Request(False, config.address(0, 300 + index)), at=start)
    await env.until_edge(start + 20)
    status = await env.read(STATUS)
    await env.write(CTRL, CTRL_INIT_START | CTRL_WB_EN)
    env.log.info("STATUS %#x before the start at edge %d", status, env.init_started)
    assert status >> STATUS_WB_SHIFT & 1, "no write-back waiting before the start"
    await env.wait_init()
    cancelled = await env.read(WB_CANCELLED)
    assert cancelled == 1, f"WB_CANCELLED reads {cancelled} after a start with one write-back waiting"
    await works_normally(env, count=100)
    await env.check_counters()

    # RESPONSES HELD
    await hold_responses(env, 10)
    await env.write(CTRL, CTRL_INIT_START | CTRL_WB_EN)
    await env.cycles(30)
    assert env.model.init_busy
    env.sink.ready_fn = None
    await env.wait_init()
    await works_normally(env, count=100)
    await env.finish()
