import cocotb

from edac_agents import random_request
from edac_env import EdacEnv
from edac_gl_memory import use_macros
from edac_model import (
    CORRECTED_HOST, CORRECTED_SCRUB, CTRL, CTRL_SCRUB_EN, CTRL_WB_EN, INJECT_ARM, INJECT_CHECK, INJECT_DATA,
    IRQ_ENABLE, IRQ_MASK, REGISTER_NAMES, SCRUB_PERIOD, SCRUB_POSITION, UNCORRECTABLE, WB_SKIPPED, WB_WRITTEN,
    Request,
)

# counters that the test must move, so that none of its checks is vacuous
EVENTS = (CORRECTED_HOST, UNCORRECTABLE, WB_WRITTEN, WB_SKIPPED)


@cocotb.test()
async def test_traffic_and_errors(dut):
    """Random reads, full and partial writes over both banks with the scrubber running, then
    injected errors on writes and single-bit and double-bit errors stored through the macros,
    each response, stored word, counter and the interrupt against the model."""
    env = EdacEnv(dut, seed=1802, watchdog=60_000, probes=False)
    use_macros(env)
    await env.start()
    rng = env.rng
    config = env.config
    await env.write(IRQ_ENABLE, IRQ_MASK)

    # RANDOM TRAFFIC, SCRUBBER RUNNING
    # The netlist has no internal nets for the testbench, so the response port stays ready and
    # only the request gaps vary. Response backpressure is left to the RTL runs.
    await env.write(SCRUB_PERIOD, 3)
    await env.write(CTRL, CTRL_SCRUB_EN | CTRL_WB_EN)
    for req_gap in (0.0, 0.3, 0.1):
        env.backpressure(req_gap=req_gap)
        for _ in range(800):
            env.send(random_request(rng, config, past=0.02))
        await env.drain()
    env.log.info("random traffic: %d requests, latency %s", len(env.expects), env.latency_stats())

    # INJECTION ON WRITES
    # The scrubber is stopped from here on, so that the model knows every read of a flipped word.
    await env.write(CTRL, CTRL_WB_EN)
    env.backpressure(req_gap=0.0)
    injected = [config.address(index % config.banks, 40 + index) for index in range(3)]
    for addr, data_mask, check_mask, strb in ((injected[0], 1 << 17, 0, 0xF), (injected[1], 0, 1 << 5, 0xF),
                                               (injected[2], 1 << 2, 1 << 6, 0x6)):
        await env.write(INJECT_DATA, data_mask)
        await env.write(INJECT_CHECK, check_mask)
        await env.write(INJECT_ARM, 1)
        env.send(Request(True, addr, rng.getrandbits(32), strb))
        env.send(Request(False, addr))
        await env.drain()

    # STORED ERRORS
    # The words of the first group are read one at a time, further apart than the write-back
    # bound, so that every write-back finds the register free. The second group is read back to
    # back in one bank, where write-backs are skipped, and each of its words is read once only.
    indexes = rng.sample(range(100, config.bank_words), 8)
    singles = [config.address(bank, index) for bank in range(config.banks) for index in indexes[:4]]
    crowded = [config.address(0, index) for index in indexes[4:]]
    double = config.address(1, 7)
    for addr in (*singles, *crowded):
        env.memory.flip_bits(addr, rng.randrange(39))
    env.memory.flip_bits(double, 0, 38)
    start = env.edge + 3
    for position, addr in enumerate(singles):
        env.send(Request(False, addr), at=start + position * (config.wb_bound + 5))
    await env.drain()
    for addr in (*crowded, double):
        env.send(Request(False, addr))
    await env.drain()

    await env.finish()
    counts = {REGISTER_NAMES[addr]: await env.read(addr) for addr in (*EVENTS, CORRECTED_SCRUB, SCRUB_POSITION)}
    env.log.info("counters: %s", counts)
    idle = [REGISTER_NAMES[addr] for addr in EVENTS if not counts[REGISTER_NAMES[addr]]]
    assert not idle, f"no event counted in {idle}"
    for addr in singles:
        assert env.memory.read(addr) == env.memory.codeword(addr), f"word {addr:#06x} not repaired"
    env.check_memory()
