import cocotb
from cocotb.triggers import FallingEdge

from edac_env import EdacEnv
from edac_model import (
    CTRL, CTRL_SCRUB_EN, CTRL_WB_EN, SCRUB_PERIOD, SCRUB_POSITION, WB_CANCELLED, WB_WRITTEN, Request,
)

# SCRUB REQUEST PORT OF THE ISSUE STAGE
# scrub_req_t packs valid, the word address and the starving flag, in that order.
SCRUB_VALID_BIT = 17
SCRUB_ADDR_SHIFT = 1


def read_int(handle):
    return int(str(handle.value), 2)


async def single_error(env, addr):
    env.send(Request(True, addr, env.rng.getrandbits(32)))
    await env.drain()
    await FallingEdge(env.dut.clk)
    env.memory.flip_bits(addr, env.rng.randrange(39))


@cocotb.test()
async def test_cancel_behind_read(dut):
    """Counterexample edac_no_cancel: a read finds a single-bit error and a full or partial write
    of the word is taken 0 to 5 cycles behind it, with reads of the bank in between so that the
    write-back waits. The write-back never overwrites the write, and every correction is
    written or cancelled. A write taken right behind the read issues in the read's decode cycle,
    before the write-back is loaded, and the specification counts it in WB_CANCELLED."""
    env = EdacEnv(dut, seed=1001, watchdog=120_000)
    await env.start()
    await env.write(CTRL, CTRL_WB_EN)
    rng = env.rng
    config = env.config
    for gap in range(6):
        for strb in (0xF, 0x3):
            addr = config.address(0, 100 + gap * 2 + (strb != 0xF))
            await single_error(env, addr)
            written = await env.read(WB_WRITTEN)
            cancelled = await env.read(WB_CANCELLED)
            start = env.edge + 3
            env.send(Request(False, addr), at=start)
            for index in range(gap):
                env.send(Request(False, config.address(0, 300 + index)))
            write = env.send(Request(True, addr, rng.getrandbits(32), strb))
            for index in range(4):
                env.send(Request(False, config.address(0, 310 + index)))
            env.send(Request(False, addr))
            await env.settle()
            env.check_memory([addr])
            events = (await env.read(WB_WRITTEN) - written, await env.read(WB_CANCELLED) - cancelled)
            env.log.info("gap %d, %s: write-backs written %d, cancelled %d", gap, write.request, *events)
            assert sum(events) == 1, f"gap {gap}: {events[0]} written and {events[1]} cancelled for one correction"
    await env.finish()


@cocotb.test()
async def test_hazard_behind_partial(dut):
    """Counterexample edac_no_hazard: a read, a full write and a partial write of the word of a
    partial write taken right behind it. Each sees the merged word."""
    env = EdacEnv(dut, seed=1002, watchdog=60_000)
    await env.start()
    await env.write(CTRL, CTRL_WB_EN)
    rng = env.rng
    config = env.config
    for round_index in range(6):
        addr = config.address(round_index % config.banks, 500 + round_index)
        env.send(Request(True, addr, rng.getrandbits(32)))
        await env.drain()
        start = env.edge + 3
        env.send(Request(True, addr, rng.getrandbits(32), 0b0100), at=start)
        follower = [Request(False, addr), Request(True, addr, rng.getrandbits(32)),
                    Request(True, addr, rng.getrandbits(32), 0b0001)][round_index % 3]
        env.send(follower)
        env.send(Request(False, addr))
        await env.drain()
    await env.finish()
    env.check_memory([config.address(k % config.banks, 500 + k) for k in range(6)])


@cocotb.test()
async def test_order_behind_hazard(dut):
    """Counterexample edac_issue_around: the oldest request is held by the hazard of a partial
    write to its word, and a younger request to another word of the bank is ready. Responses
    still leave in request order, with the data of each word."""
    env = EdacEnv(dut, seed=1003, watchdog=60_000)
    await env.start()
    await env.write(CTRL, CTRL_WB_EN)
    rng = env.rng
    config = env.config
    for round_index in range(4):
        held = config.address(0, 600 + round_index)
        free = config.address(1 % config.banks, 700 + round_index)
        start = env.edge + 3
        env.send(Request(True, held, rng.getrandbits(32), 0b1000), at=start)
        env.send(Request(False, held))
        env.send(Request(True, free, rng.getrandbits(32)) if round_index % 2 else Request(False, free))
        env.send(Request(False, held))
        await env.drain()
    rsp_order = [expect.taken for expect in env.expects if expect.taken_rsp is not None]
    assert rsp_order == sorted(rsp_order), "responses left out of request order"
    await env.finish()


@cocotb.test()
async def test_scrub_held_by_hazard(dut):
    """Counterexample edac_scrub_bound: the host keeps the bank of a scrub read busy until it
    starves; at that point a partial write to the scrub read's word has just issued, and a second
    partial write of the bank takes the port that the hazard leaves free. The scrub read then
    waits for both reserved cycles. The specification bounds its wait by ScrubStarve + 3 cycles
    after it is raised; the model shows ScrubStarve + 4."""
    env = EdacEnv(dut, seed=1004, watchdog=200_000)
    await env.start()
    config = env.config
    rng = env.rng
    issue = env.dut.u_edac.u_issue
    bound = config.scrub_starve + 3
    waits = []
    state = {"raised": None, "addr": None, "offset": 0, "planned": False}

    def plan(raised, target):
        """Reads of the scrub read's bank at every edge up to the turn, then the two partial writes."""
        bank = config.bank(target)
        other = config.address(bank, (config.index(target) + 7) % config.bank_words)
        env.host.queue.clear()
        turn = raised + config.scrub_starve + state["offset"]
        for edge in range(raised + 1, turn):
            env.send(Request(False, config.address(bank, (config.index(target) + 100 + edge) % config.bank_words)),
                     at=edge)
        env.send(Request(True, target, rng.getrandbits(32), 0b0001), at=turn)
        env.send(Request(True, other, rng.getrandbits(32), 0b0010), at=turn + 1)

    def watch(edge):
        request = read_int(issue.scrub_req_i)
        if request >> SCRUB_VALID_BIT & 1 and state["raised"] is None:
            state["raised"] = edge
            state["addr"] = request >> SCRUB_ADDR_SHIFT & 0xFFFF
            if not state["planned"]:
                plan(edge, state["addr"])
                state["planned"] = True
        if state["raised"] is not None and read_int(issue.scrub_gnt_o):
            waits.append((edge + 1 - state["raised"], state["addr"]))
            state["raised"] = None

    env.watchers.append(watch)
    await env.write(SCRUB_PERIOD, 300)
    await env.write(CTRL, CTRL_WB_EN | CTRL_SCRUB_EN)
    for offset in range(-3, 4):
        position = await env.read(SCRUB_POSITION)
        bank = config.bank(position)
        state["offset"] = offset
        state["planned"] = False
        for index in range(600):
            env.send(Request(False, config.address(bank, (index * 5 + 1) % config.bank_words)))
        await env.until(lambda: state["planned"], limit=3000)
        await env.drain()
        env.log.info("offset %d: scrub read of %#06x, waits %s", offset, state["addr"], waits[-2:])
    env.watchers.remove(watch)
    longest = max(wait for wait, _ in waits)
    env.log.info("longest scrub wait %d cycles, bound %d", longest, bound)
    assert longest <= bound, f"a scrub read waited {longest} cycles, over ScrubStarve + 3 = {bound}"


@cocotb.test()
async def test_repeat_meets_cancel(dut):
    """A write-back of a word waits behind reads of its bank, a second read of the word finds the
    same error, and a write of the word is taken right behind that read, so it issues in the
    read's decode cycle. The waiting write-back is cancelled by the write. The second correction
    is of the word of the write-back waiting as its decode cycle starts, so it is dropped without
    a count, the first of the rules judged in that cycle. Exactly one write-back event is counted."""
    env = EdacEnv(dut, seed=1005, watchdog=60_000)
    await env.start()
    await env.write(CTRL, CTRL_WB_EN)
    rng = env.rng
    config = env.config
    addr = config.address(0, 800)
    await single_error(env, addr)
    written = await env.read(WB_WRITTEN)
    cancelled = await env.read(WB_CANCELLED)
    start = env.edge + 3
    env.send(Request(False, addr), at=start)
    for index in range(6):
        env.send(Request(False, config.address(0, 900 + index)))
    env.send(Request(False, addr))
    env.send(Request(True, addr, rng.getrandbits(32)))
    for index in range(4):
        env.send(Request(False, config.address(0, 910 + index)))
    await env.drain()
    await env.cycles(config.wb_bound + 5)
    env.check_memory([addr])
    events = (await env.read(WB_WRITTEN) - written, await env.read(WB_CANCELLED) - cancelled)
    env.log.info("write-backs written %d, cancelled %d", *events)
    assert events == (0, 1), f"{events[0]} written and {events[1]} cancelled, one cancellation expected"


@cocotb.test()
async def test_correction_when_register_written(dut):
    """Two reads of a word with a single-bit error back to back on an idle bank: the write-back of
    the first is written in the decode cycle of the second. The second read read the word before
    it was rewritten, so it answers corrected. The register holds the word as that cycle starts,
    so the second correction is dropped without a count, and one write-back is written."""
    env = EdacEnv(dut, seed=1006, watchdog=60_000)
    await env.start()
    await env.write(CTRL, CTRL_WB_EN)
    config = env.config
    addr = config.address(0, 820)
    await single_error(env, addr)
    written = await env.read(WB_WRITTEN)
    start = env.edge + 3
    env.send(Request(False, addr), at=start)
    second = env.send(Request(False, addr))
    await env.drain()
    await env.cycles(config.wb_bound + 5)
    env.check_memory([addr])
    assert second.expect.corrected == 1, f"second read answered {second.expect}"
    count = await env.read(WB_WRITTEN) - written
    assert count == 1, f"{count} write-backs written for one word"
