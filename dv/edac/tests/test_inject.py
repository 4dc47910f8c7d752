import cocotb
import pytest
from cocotb.triggers import FallingEdge

from edac_env import EdacEnv
from edac_model import BUILD, CTRL, CTRL_WB_EN, INJECT_ARM, INJECT_CHECK, INJECT_DATA, Request


async def masks(env, data, check):
    await env.write(INJECT_DATA, data)
    await env.write(INJECT_CHECK, check)


def marked(env, items):
    return [item for item in items if item.expect is not None and item.expect.marked]


@cocotb.test()
async def test_inject_across_banks(dut):
    """Armed, a partial write to one bank is taken and a full write to the other bank one cycle
    later, so the full write is stored first. The mask lands in the word of the partial write,
    the first write taken, and the full write is stored clean. Both orders and both mask weights."""
    env = EdacEnv(dut, seed=901, watchdog=80_000)
    await env.start()
    banks = await env.read(BUILD) & 0xFF
    if banks < 2:
        reason = f"BUILD shows {banks} bank, and the two writes must go to different banks"
        env.log.info("skipped: %s", reason)
        pytest.skip(reason)
    await env.write(CTRL, CTRL_WB_EN)
    rng = env.rng
    config = env.config
    for round_index, (data_mask, check_mask) in enumerate([(1 << 7, 0), (1 << 3 | 1 << 20, 0), (0, 1 << 2),
                                                            (1 << 31, 1 << 6)]):
        partial_addr = config.address(round_index % 2, 10 + round_index)
        full_addr = config.address(1 - round_index % 2, 20 + round_index)
        for addr in (partial_addr, full_addr):
            env.send(Request(True, addr, rng.getrandbits(32)))
        await env.drain()
        await masks(env, data_mask, check_mask)
        await env.write(INJECT_ARM, 1)
        start = env.edge + 3
        first = Request(True, partial_addr, rng.getrandbits(32), rng.choice([1, 3, 8]))
        second = Request(True, full_addr, rng.getrandbits(32))
        if round_index >= 2:
            first, second = second, first
        items = [env.send(first, at=start), env.send(second), env.send(Request(False, partial_addr)),
                 env.send(Request(False, full_addr))]
        await env.drain()
        hit = marked(env, items)
        assert [item.request for item in hit] == [first], f"marked: {hit}"
        await env.settle()
        env.check_memory([partial_addr, full_addr])
        env.log.info("round %d: %s marked, masks %#x/%#x, stored words as the model has them", round_index,
                     first, data_mask, check_mask)
    await env.finish()


@cocotb.test()
async def test_arm_and_write_in_one_cycle(dut):
    """A write taken at the edge that performs the arm is not marked, and the next write is. A
    disarm performed at the edge a marked write is taken leaves it marked."""
    env = EdacEnv(dut, seed=902, watchdog=60_000)
    await env.start()
    await env.write(CTRL, CTRL_WB_EN)
    rng = env.rng
    config = env.config
    await masks(env, 1 << 12, 0)
    for kind in ("arm", "disarm"):
        setup = env.edge + 12
        if kind == "arm":
            env.write_at(setup, INJECT_ARM, 1)
        else:
            await env.write(INJECT_ARM, 1)
            setup = env.edge + 12
            env.write_at(setup, INJECT_ARM, 0)
        same = env.send(Request(True, config.address(0, 30), rng.getrandbits(32)), at=setup)
        after = env.send(Request(True, config.address(1 % config.banks, 31), rng.getrandbits(32), 0b0101))
        await env.drain()
        assert same.expect.taken == setup, f"the write was taken at edge {same.expect.taken}, not {setup}"
        if kind == "arm":
            assert not same.expect.marked and after.expect.marked, f"arm at {setup}: {same}, {after}"
        else:
            assert same.expect.marked and not after.expect.marked, f"disarm at {setup}: {same}, {after}"
        await env.settle()
        env.check_memory([config.address(0, 30), config.address(1 % config.banks, 31)])
    assert await env.read(INJECT_ARM) == 0
    await env.finish()


@cocotb.test()
async def test_inject_failed_partial_and_write_back(dut):
    """A marked partial write that fails on a double-bit error writes nothing and spends the
    injection. A marked write stored while a write-back of the other bank is written in the same
    cycle puts the mask in its own word only."""
    env = EdacEnv(dut, seed=903, watchdog=80_000)
    await env.start()
    await env.write(CTRL, CTRL_WB_EN)
    rng = env.rng
    config = env.config
    await masks(env, 1 << 5, 0)

    # failed partial write
    target = config.address(0, 40)
    env.send(Request(True, target, rng.getrandbits(32)))
    await env.drain()
    await FallingEdge(dut.clk)
    env.memory.flip_bits(target, 1, 2)
    await env.write(INJECT_ARM, 1)
    failed = env.send(Request(True, target, rng.getrandbits(32), 0b0010))
    clean = env.send(Request(True, config.address(0, 41), rng.getrandbits(32)))
    await env.drain()
    assert failed.expect.marked and failed.expect.error and not clean.expect.marked
    await env.settle()
    env.check_memory([target, config.address(0, 41)])

    # marked writes beside write-backs of the other bank
    other_bank = 1 % config.banks
    for round_index in range(8):
        repaired = config.address(other_bank, 60 + round_index)
        written = config.address(0, 70 + round_index)
        env.send(Request(True, repaired, rng.getrandbits(32)))
        await env.drain()
        await FallingEdge(dut.clk)
        env.memory.flip_bits(repaired, rng.randrange(39))
        await env.write(INJECT_ARM, 1)
        start = env.edge + 3
        env.send(Request(False, repaired), at=start)
        for _ in range(rng.randrange(0, 4)):
            env.send(Request(False, config.address(other_bank, 200 + rng.randrange(100))))
        env.send(Request(True, written, rng.getrandbits(32), rng.choice([0xF, 0x1, 0x6])))
        await env.settle()
        env.check_memory([repaired, written])
    await env.finish()


@cocotb.test()
async def test_inject_skips_write_past_memory(dut):
    """Armed, a write to an address past the memory is not marked and leaves the arm set, so the
    next write to the memory takes the masks."""
    env = EdacEnv(dut, seed=904, watchdog=40_000)
    await env.start()
    rng = env.rng
    config = env.config
    target = config.address(0, 7)
    env.send(Request(True, target, rng.getrandbits(32)))
    await env.drain()
    await masks(env, 1 << 9, 0)
    await env.write(INJECT_ARM, 1)
    past = env.send(Request(True, config.words + 5, rng.getrandbits(32)))
    await env.drain()
    assert not marked(env, [past]), "a write past the memory was marked"
    assert await env.read(INJECT_ARM) == 1, "a write past the memory cleared the arm"
    hit = env.send(Request(True, target, rng.getrandbits(32)))
    env.send(Request(False, target))
    await env.drain()
    assert marked(env, [hit]) == [hit], "the first write to the memory after the arm was not marked"
    assert await env.read(INJECT_ARM) == 0, "the arm stayed set after the marked write"
    await env.settle()
    env.check_memory([target])
    await env.finish()
