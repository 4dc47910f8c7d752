import cocotb
from cocotb.triggers import FallingEdge

from edac_agents import random_request
from edac_code import CODE_BITS, CODE_MASK
from edac_env import EdacEnv
from edac_model import (
    CTRL, CTRL_SCRUB_EN, CTRL_WB_EN, ERROR_LOG, IRQ_ENABLE, IRQ_MASK, IRQ_STATUS, LOG_DOUBLE, LOG_VALID,
    SCRUB_PERIOD, SCRUB_POSITION, SWEEPS, Request,
)


async def start(env, ctrl=CTRL_WB_EN):
    await env.start()
    await env.write(CTRL, ctrl)
    await env.write(IRQ_ENABLE, IRQ_MASK)


async def quiet_flip(env, addr, *bits):
    await FallingEdge(env.dut.clk)
    env.memory.flip_bits(addr, *bits)


async def clear_log(env):
    await env.write(ERROR_LOG, LOG_VALID)
    await env.write(IRQ_STATUS, IRQ_MASK)


@cocotb.test()
async def test_error_table(dut):
    """Every host row of the error table in turn, each with a clean log: the response, the
    stored word, the counters, the log and the interrupt against the model."""
    env = EdacEnv(dut, seed=601, watchdog=60_000)
    await start(env)
    rng = env.rng
    rows = [
        ("read, single-bit error", (5,), Request(False, 100)),
        ("read, single-bit error in a check bit", (35,), Request(False, 101)),
        ("read, double-bit error", (2, 30), Request(False, 102)),
        ("partial write, single-bit error", (17,), Request(True, 103, 0xA5A5_A5A5, 0b0110)),
        ("partial write, double-bit error", (0, 33), Request(True, 104, 0x5555_5555, 0b1000)),
        ("partial write with strobe 0, single-bit error", (9,), Request(True, 105, 0, 0)),
        ("full write over a double-bit error", (1, 2), Request(True, 106, 0x0F0F_0F0F)),
    ]
    for name, bits, request in rows:
        env.send(Request(True, request.addr, rng.getrandbits(32)))
        await env.drain()
        await quiet_flip(env, request.addr, *bits)
        item = env.send(request)
        await env.settle()
        env.send(Request(False, request.addr))
        await env.settle()
        await env.check_counters()
        await env.check_irq()
        env.log.info("%s: %s", name, item.expect)
        await clear_log(env)
    await env.finish()
    env.check_memory(range(100, 107))


@cocotb.test()
async def test_stuck_words(dut):
    """A word of all zeros and a word of all ones, as a macro that lost its content or a stuck
    bus gives, reads as uncorrectable, never as corrected, from the host and from the scrubber."""
    env = EdacEnv(dut, seed=602, watchdog=60_000)
    await start(env)
    for value in (0, CODE_MASK):
        for addr in (200, 201):
            await FallingEdge(env.dut.clk)
            env.memory.force(addr, value)
        items = [env.send(Request(False, 200)), env.send(Request(True, 201, 0xFFFF_0000, 0b0011))]
        await env.settle()
        for item in items:
            rsp = item.expect
            assert rsp.error == 1 and rsp.corrected == 0, \
                f"stored word {value:#012x}: {item.request} answered {rsp}, the specification wants an error"
        await env.check_counters()
        env.log.info("IRQ_STATUS %#x after stuck words %#012x", await env.read(IRQ_STATUS), value)
        assert env.memory.read(201) == value, "a failed partial write changed the stuck word"
        env.check_irq_pin = False
        await clear_log(env)
        status = await env.read(IRQ_STATUS)
        env.log.info("IRQ_STATUS %#x after the clear", status)
        env.check_irq_pin = True

    # the scrubber over the stuck words, told to the model pass by pass
    await FallingEdge(env.dut.clk)
    env.memory.force(2, CODE_MASK)
    stuck = (2, 200, 201)
    await env.write(SCRUB_PERIOD, 1)
    env.check_irq_pin = False
    first = (await env.read(SCRUB_POSITION), await env.read(SWEEPS))
    await env.write(CTRL, CTRL_WB_EN | CTRL_SCRUB_EN)
    await env.cycles(env.config.words + 20)
    await env.write(CTRL, CTRL_WB_EN)
    await env.cycles(4)
    last = (await env.read(SCRUB_POSITION), await env.read(SWEEPS))
    reads = (last[1] - first[1]) * env.config.words + last[0] - first[0]
    for index in range(reads):
        addr = (first[0] + index) % env.config.words
        if addr in stuck:
            env.scrub_seen(addr)
    await env.cycles(2)
    env.check_irq_pin = True
    for addr in stuck:
        assert env.memory.read(addr) == CODE_MASK, f"the scrubber rewrote the all-ones word {addr:#06x}"
    await env.check_counters()
    log = await env.read(ERROR_LOG)
    assert log & LOG_VALID and log & LOG_DOUBLE, f"ERROR_LOG {log:#010x} after stuck words were scrubbed"
    await env.check_irq()


@cocotb.test()
async def test_flips_under_traffic(dut):
    """Single and double flips placed at random in words of a small set under random traffic to
    the same set: words about to be read, partially written, or with a write-back waiting. Every
    response, counter, the log and the stored words against the model."""
    env = EdacEnv(dut, seed=603, watchdog=200_000)
    await start(env)
    rng = env.rng
    config = env.config
    hot = [config.address(bank, rng.randrange(config.bank_words)) for bank in range(config.banks) for _ in range(3)]
    placed = {"single": 0, "double": 0}

    def in_flight(addr):
        # a partial write stores its merged word one edge after its decode
        return any(expect.request.addr == addr and (expect.seen is None or env.edge <= expect.seen + 2)
                   for expect in env.expects[-8:]) \
            or any(item.request.addr == addr for item in ([env.host.item] if env.host.item else []))

    def upset(edge):
        if rng.random() > 0.05:
            return
        addr = rng.choice(hot)
        if in_flight(addr):
            return
        flips = bin(env.model.word(addr).flips).count("1")
        if flips >= 2:
            return
        count = rng.choice([1, 1, 2]) if flips == 0 else 1
        bits = rng.sample([bit for bit in range(CODE_BITS) if not env.model.word(addr).flips >> bit & 1], count)
        env.memory.flip_bits(addr, *bits)
        placed["single" if count == 1 else "double"] += 1

    env.watchers.append(upset)
    env.backpressure(rsp_ready=0.8, req_gap=0.2)
    for _ in range(3000):
        env.send(random_request(rng, config, addr=rng.choice(hot), reads=0.5, partials=0.3))
    await env.drain()
    env.watchers.remove(upset)
    env.log.info("flips placed under traffic: %s", placed)
    assert placed["single"] and placed["double"], f"too few flips placed: {placed}"
    await env.finish()
    env.check_memory(hot)
