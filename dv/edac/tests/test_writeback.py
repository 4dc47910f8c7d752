import cocotb

from edac_code import DATA_MASK
from edac_env import EdacEnv
from edac_model import (
    CORRECTED_HOST, CTRL, CTRL_WB_EN, WB_CANCELLED, WB_SKIPPED, WB_WRITTEN, Request, strobe_mask,
)

FLIPPED_BIT = 3  # data bit in byte lane 0, which the partial write keeps


async def waiting_word(env, addr):
    """Store random data in `addr` and flip one data bit of it. Returns the data."""
    data = env.rng.getrandbits(32)
    env.send(Request(True, addr, data))
    await env.settle()
    env.memory.flip_bits(addr, FLIPPED_BIT)
    return data


async def expect_count(env, addr, want):
    got = await env.read(addr)
    assert got == want, f"counter {addr:#05x} reads {got}, expected {want}"


@cocotb.test()
async def test_partial_write_cancels(dut):
    """A partial write to a word whose write-back waits cancels it, and the word afterwards holds
    the new bytes merged into the corrected old word."""
    env = EdacEnv(dut, seed=1201, watchdog=20_000)
    await env.start()
    await env.write(CTRL, CTRL_WB_EN)
    config = env.config
    for bank in range(config.banks):
        addr = config.address(bank, 40 + bank)
        data = await waiting_word(env, addr)
        for counter in (CORRECTED_HOST, WB_CANCELLED, WB_WRITTEN):
            await env.write(counter, 0)
        wdata = env.rng.getrandbits(32)
        strb = 0xC
        read, late, _ = env.behind_writeback(addr, Request(True, addr, wdata, strb))
        await env.drain()
        assert (read.expect.rdata, read.expect.corrected) == (data, 1), f"read of {addr:#06x}: {read.expect}"
        assert late.expect.corrected == 1 and not late.expect.error, \
            f"partial write over the waiting write-back: {late.expect}"

        lanes = strobe_mask(strb)
        merged = (data & ~lanes | wdata & lanes) & DATA_MASK
        stored = env.memory.read(addr)
        assert stored == env.model.encode(merged), \
            f"{addr:#06x} stores {stored:#012x}, the merge of {wdata:#010x}/{strb:x} into {data:#010x} encodes " \
            f"as {env.model.encode(merged):#012x}"
        check = env.send(Request(False, addr))
        await env.settle()
        assert (check.expect.rdata, check.expect.corrected) == (merged, 0), f"read after the merge: {check.expect}"
        await expect_count(env, WB_CANCELLED, 1)
        await expect_count(env, WB_WRITTEN, 0)
        await expect_count(env, CORRECTED_HOST, 2)
    await env.finish()


@cocotb.test()
async def test_full_write_cancels(dut):
    """A full write to a word whose write-back waits cancels it and stores the new word."""
    env = EdacEnv(dut, seed=1202, watchdog=20_000)
    await env.start()
    await env.write(CTRL, CTRL_WB_EN)
    config = env.config
    addr = config.address(config.banks - 1, 57)
    await waiting_word(env, addr)
    wdata = env.rng.getrandbits(32)
    env.behind_writeback(addr, Request(True, addr, wdata))
    await env.drain()
    stored = env.memory.read(addr)
    assert stored == env.model.encode(wdata), f"{addr:#06x} stores {stored:#012x} after a full write of {wdata:#010x}"
    await expect_count(env, WB_CANCELLED, 1)
    await expect_count(env, WB_WRITTEN, 0)
    await env.finish()


@cocotb.test()
async def test_read_while_waiting(dut):
    """A read of a word whose write-back waits corrects the stored word again with the same answer,
    and the write-back is written once the bank is free."""
    env = EdacEnv(dut, seed=1203, watchdog=20_000)
    await env.start()
    await env.write(CTRL, CTRL_WB_EN)
    config = env.config
    addr = config.address(0, 71)
    data = await waiting_word(env, addr)
    read, late, _ = env.behind_writeback(addr, Request(False, addr))
    await env.settle()
    for item in (read, late):
        assert (item.expect.rdata, item.expect.corrected, item.expect.error) == (data, 1, 0), \
            f"read of {addr:#06x} while its write-back waits: {item.expect}"
    assert env.memory.read(addr) == env.model.encode(data), f"{addr:#06x} not repaired by its write-back"
    await expect_count(env, WB_WRITTEN, 1)
    await expect_count(env, WB_CANCELLED, 0)
    await expect_count(env, WB_SKIPPED, 0)
    await expect_count(env, CORRECTED_HOST, 2)
    await env.finish()
