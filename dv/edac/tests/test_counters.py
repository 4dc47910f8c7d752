import cocotb

from edac_backdoor import CounterFlops
from edac_code import CODE_BITS
from edac_env import EdacEnv
from edac_model import (
    BUILD, BUILD_TMR, COUNT_MAX, CORRECTED_HOST, CORRECTED_SCRUB, CTRL, CTRL_SCRUB_EN, CTRL_WB_EN, DISAGREE,
    PARITY_ERRORS, REGISTER_NAMES, SCRUB_PERIOD, SCRUB_POSITION, SWEEPS, WB_CANCELLED, WB_WRITTEN, Request,
)
from edac_upsets import protected_registers
from test_held import DECODE_CODE, issue_flop, read_flop, remember, tell_model

NEAR_FULL = COUNT_MAX - 1  # two events saturate a counter preloaded here
MARK = 0x1000
REPLICAS = ("replica_a", "replica_b", "replica_c")  # charged to DISAGREE_0, _1 and _2
SCRUB_MARGIN = 100  # scrub reads past a word before its effect is read back

# (value read, clear edge after the counting edge) of each event: two events saturate the counter, a
# clear at the counting edge leaves the event's count, and a clear one edge later leaves nothing
ROUNDS = ((COUNT_MAX, None), (COUNT_MAX, None), (1, 0), (0, 1))


class ScrubTravel:
    """Scrub reads since the start, from SCRUB_POSITION polled over APB."""

    def __init__(self, env, start):
        self.env = env
        self.position = start
        self.reads = 0
        self.wraps = 0

    async def until(self, reads):
        words = self.env.config.words
        limit = self.env.edge + 2 * (reads - self.reads) + 1000
        while self.reads < reads:
            position = await self.env.read(SCRUB_POSITION)
            step = (position - self.position) % words
            if position < self.position:
                self.wraps += 1
            self.reads += step
            self.position = position
            if self.env.edge > limit:
                self.env.fail(f"scrubber at {self.reads} of {reads} reads at period 1")


async def expect_count(env, addr, want):
    got = await env.read(addr)
    assert got == want, f"{REGISTER_NAMES[addr]} reads {got:#06x}, expected {want:#06x}"


async def check_slots(env, flops):
    """Each counter reads the mark of its own slot."""
    marks = {addr: MARK + slot for addr, slot in flops.slots.items()}
    flops.preload(marks)
    await env.cycles(3)
    for addr, mark in marks.items():
        await expect_count(env, addr, mark)
    env.log.info("count_q: %d bits, slots %s", flops.width,
                 {REGISTER_NAMES[addr]: slot for addr, slot in flops.slots.items()})


def clear_round(env, addr, counted, clear):
    """Schedule the clear of one of ROUNDS for an event that counts at edge `counted`."""
    if clear is None:
        return
    env.write_at(counted + clear, addr, 0)
    if clear == 0:
        env.at(counted, lambda: env.model.clear_met(addr))


async def upset_rounds(env, addr, upset, count_delay):
    """ROUNDS of counter `addr`. `upset` runs at a falling edge, and counts at the edge `count_delay` later."""
    for want, clear in ROUNDS:
        edge = env.edge + 4
        env.at(edge, upset)
        clear_round(env, addr, edge + count_delay, clear)
        await env.until_edge(edge + 6)
        await expect_count(env, addr, want)


async def held_data_errors(env, count):
    """`count` partial writes, each with one flip of a strobed data bit in its held code while it
    is in decode, so each counts once in PARITY_ERRORS."""
    handle = issue_flop(env, DECODE_CODE, CODE_BITS)
    config = env.config
    for index in range(count):
        addr = config.address(0, 60 + index)
        env.send(Request(True, addr, env.rng.getrandbits(32)))
        await env.drain()
        wdata = env.rng.getrandbits(32)
        code = env.model.encode(wdata)
        mask = 1 << env.rng.randrange(8)
        item = env.send(Request(True, addr, wdata, 0b0001))
        remember(env, item)
        state = {"done": False}

        def watch(edge, item=item, code=code, mask=mask, state=state):
            # the flop holds X until the first partial write reaches decode
            if state["done"] or item.expect is None or not handle.value.is_resolvable or read_flop(handle) != code:
                return
            handle.value = code ^ mask
            tell_model(env, item, mask)
            state["done"] = True

        env.watchers.append(watch)
        await env.drain()
        env.watchers.remove(watch)
        assert state["done"], f"the partial write to {addr:#06x} never showed its held code in decode"


@cocotb.test()
async def test_counters_saturate(dut):
    """Counters preloaded to 0xFFFE through the backdoor reach 0xFFFF with real events and stay
    there. A clear that meets an event leaves the event's count, tried where the ports fix the
    counting edge (WB_CANCELLED, PARITY_ERRORS, DISAGREE_0 to 2) and not for scrub corrections,
    write-backs written or sweeps."""
    env = EdacEnv(dut, seed=1101, watchdog=120_000)
    await env.start()
    config = env.config
    model = env.model
    rng = env.rng
    await env.write(CTRL, CTRL_WB_EN)

    flops = CounterFlops(env)
    await check_slots(env, flops)
    flops.preload({addr: NEAR_FULL for addr in flops.slots})
    await env.cycles(3)
    await env.check_counters()
    await expect_count(env, SWEEPS, NEAR_FULL)

    # SCRUB CORRECTIONS, THEIR WRITE-BACKS AND SWEEPS
    words = config.words
    await env.write(SCRUB_PERIOD, 1)
    start = await env.read(SCRUB_POSITION)
    first = (start + words // 4) % words
    second = (start + 3 * words // 4) % words
    env.memory.flip_bits(first, rng.randrange(39))
    env.memory.flip_bits(second, rng.randrange(39))
    travel = ScrubTravel(env, start)
    await env.write(CTRL, CTRL_WB_EN | CTRL_SCRUB_EN)
    checkpoints = sorted([(words // 4 + SCRUB_MARGIN, "word", first),
                          (3 * words // 4 + SCRUB_MARGIN, "word", second),
                          (words - start + SCRUB_MARGIN, "sweep", 1),
                          (2 * words - start + SCRUB_MARGIN, "sweep", 2)])
    for reads, kind, target in checkpoints:
        await travel.until(reads)
        if kind == "sweep":
            assert travel.wraps >= target, f"{travel.wraps} wraps of SCRUB_POSITION in {travel.reads} scrub reads"
            await expect_count(env, SWEEPS, COUNT_MAX)
        else:
            env.scrub_seen(target)
            await env.cycles(2)
            await expect_count(env, CORRECTED_SCRUB, COUNT_MAX)
            await expect_count(env, WB_WRITTEN, COUNT_MAX)
    await env.write(CTRL, CTRL_WB_EN)
    await env.settle()
    for addr in (first, second):
        assert env.memory.read(addr) == env.memory.codeword(addr), f"word {addr:#06x} not repaired by the scrubber"
    env.log.info("%d scrub reads, %d wraps of SCRUB_POSITION", travel.reads, travel.wraps)

    # HOST WRITE-BACKS
    for index in (3, 4):
        addr = config.address(0, index)
        env.memory.flip_bits(addr, rng.randrange(39))
        env.send(Request(False, addr))
        await env.settle()
        await expect_count(env, WB_WRITTEN, COUNT_MAX)
        await expect_count(env, CORRECTED_HOST, COUNT_MAX)

    # CANCELLED WRITE-BACKS
    # The write counts as it issues, in the cycle after its take.
    for round, (want, clear) in enumerate(ROUNDS):
        addr = config.address(0, 10 + round)
        env.memory.flip_bits(addr, rng.randrange(39))
        _, _, taken = env.behind_writeback(addr, Request(True, addr, rng.getrandbits(32)))
        clear_round(env, WB_CANCELLED, taken + 1, clear)
        await env.drain()
        await expect_count(env, WB_CANCELLED, want)

    # PARITY AND REPLICA UPSETS
    if not await env.read(BUILD) & BUILD_TMR:
        env.log.info("build without TMR (BUILD bit 24 clear): no register has replicas, so DISAGREE_0 to 2 are "
                     "not driven, and PARITY_ERRORS is driven by held write data only")
        await held_data_errors(env, 2)
        await expect_count(env, PARITY_ERRORS, COUNT_MAX)
    else:
        tmr, parity = await protected_registers(env)
        period = [register for register in parity if register.width == 16 and ".u_regs." in register.path]
        if len(period) != 1:
            raise AssertionError(f"expected the one 16-bit parity register of SCRUB_PERIOD in u_regs, found {period}")
        period = period[0]

        def parity_upset():
            period.flip(period.width)
            model.register_upset(SCRUB_PERIOD)

        await env.write(SCRUB_PERIOD, 700)
        assert period.read() & 0xFFFF == 700, f"{period.path} holds {period.read():#x}, SCRUB_PERIOD was written 700"
        await upset_rounds(env, PARITY_ERRORS, parity_upset, 1)
        await env.read(SCRUB_PERIOD)

        held = [register for register in tmr if ".u_regs." in register.path] or tmr
        register = held[0]
        for replica, addr in enumerate(DISAGREE):

            def replica_upset(replica=replica):
                register.flip(replica, 0)
                model.disagree(replica)

            env.log.info("%s of %s upset for %s", REPLICAS[replica], register.name, REGISTER_NAMES[addr])
            await upset_rounds(env, addr, replica_upset, 2)

    await env.finish()
