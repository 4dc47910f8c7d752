import cocotb

from edac_env import EdacEnv, value_steps
from edac_model import CTRL, CTRL_INIT_START, CTRL_SCRUB_EN, CTRL_WB_EN, SCRUB_PERIOD, SCRUB_POSITION, STATUS, Request

READ_LATENCY = 3       # response takeable at edge n + 3
PARTIAL_WAIT = 2       # a request to the word of a partial write issued just before it
MAX_WAIT = 4           # cycles a request waits at most once it is the oldest


def bank_words(config, bank, count, first=0):
    return [config.address(bank, (first + index) % config.bank_words) for index in range(count)]


def alternating(config, count, first=0):
    return [config.address(index % config.banks, first + index // config.banks) for index in range(count)]


async def stream(env, requests):
    """Offer `requests` back to back from the next edge. Returns their HostItems once answered."""
    start = env.edge + 2
    items = [env.send(request, at=start) for request in requests]
    await env.drain(quiet=2)
    return items


def assert_one_a_cycle(items, label):
    edges = [item.taken for item in items]
    gaps = [later - earlier for earlier, later in zip(edges, edges[1:])]
    assert all(gap == 1 for gap in gaps), f"{label}: takes not one a cycle, gaps {sorted(set(gaps))}"


def assert_latency(env, items, want, label):
    latencies = [env.latency(item.expect) for item in items]
    wrong = [(item.request, value) for item, value in zip(items, latencies) if value != want]
    assert not wrong, f"{label}: {len(wrong)} responses not takeable at edge n + {want}, e.g. {wrong[:3]}"


@cocotb.test()
async def test_full_rate_and_read_latency(dut):
    """Full-word reads and writes are taken one a cycle on every bank and across banks with the
    scrubber off, and every read's response is takeable at edge n + 3."""
    env = EdacEnv(dut, seed=201, watchdog=40_000)
    await env.start()
    rng = env.rng
    config = env.config
    await env.write(CTRL, CTRL_WB_EN)

    for bank in range(config.banks):
        addresses = bank_words(config, bank, 120, rng.randrange(config.bank_words))
        writes = await stream(env, [Request(True, addr, rng.getrandbits(32)) for addr in addresses])
        reads = await stream(env, [Request(False, addr) for addr in addresses])
        assert_one_a_cycle(writes, f"full writes in bank {bank}")
        assert_one_a_cycle(reads, f"reads in bank {bank}")
        assert_latency(env, reads, READ_LATENCY, f"reads in bank {bank}")
        mixed = await stream(env, [Request(rng.random() < 0.5, addr, rng.getrandbits(32)) for addr in addresses])
        assert_one_a_cycle(mixed, f"reads and full writes in bank {bank}")
        assert_latency(env, [item for item in mixed if not item.request.write], READ_LATENCY,
                       f"reads among full writes in bank {bank}")

    addresses = alternating(config, 200, rng.randrange(config.bank_words // 2))
    mixed = await stream(env, [Request(rng.random() < 0.5, addr, rng.getrandbits(32)) for addr in addresses])
    assert_one_a_cycle(mixed, "reads and full writes across banks")
    assert_latency(env, [item for item in mixed if not item.request.write], READ_LATENCY, "reads across banks")
    random_banks = [rng.randrange(config.words) for _ in range(200)]
    mixed = await stream(env, [Request(rng.random() < 0.5, addr, rng.getrandbits(32)) for addr in random_banks])
    assert_one_a_cycle(mixed, "reads and full writes to random words")

    isolated = []
    for _ in range(20):
        isolated.append(env.send(Request(False, rng.randrange(config.words)), delay=rng.randint(0, 6)))
    await env.drain()
    assert_latency(env, isolated, READ_LATENCY, "isolated reads")
    env.log.info("full-word streams: one take a cycle, read latency %s", env.latency_stats())
    await env.finish()


@cocotb.test()
async def test_partial_write_rate(dut):
    """Partial writes to different words are taken one every two cycles in one bank and two every
    three when they alternate between banks. A request to the word of the partial write just
    before it waits two cycles, and the port slot reserved for the merged word delays one other
    request of the bank by one cycle."""
    env = EdacEnv(dut, seed=202, watchdog=40_000)
    await env.start()
    rng = env.rng
    config = env.config
    await env.write(CTRL, CTRL_WB_EN)

    def partial(addr):
        return Request(True, addr, rng.getrandbits(32), rng.randrange(1, 15))

    for bank in range(config.banks):
        items = await stream(env, [partial(addr) for addr in bank_words(config, bank, 100, rng.randrange(2048))])
        edges = [item.taken for item in items][10:90]
        spans = {later - earlier for earlier, later in zip(edges, edges[2:])}
        assert spans == {4}, f"bank {bank}: two partial writes take {sorted(spans)} cycles, expected one every two"
        assert_latency(env, items[:1], READ_LATENCY, "first partial write")

    if config.banks > 1:
        first = rng.randrange(config.bank_words - 60)
        pairs = [config.address(index % 2, first + index // 2) for index in range(120)]
        items = await stream(env, [partial(addr) for addr in pairs])
        edges = [item.taken for item in items][12:108]
        spans = {later - earlier for earlier, later in zip(edges, edges[2:])}
        assert spans == {3}, f"alternating partial writes: two take {sorted(spans)} cycles, expected two every three"
    else:
        env.log.info("one bank: no alternating-bank figure")

    # a partial write taken at edge n, then one request each at n + 1 or n + 2
    addr = config.address(0, 40)
    other = config.address(0, 41)
    far = config.address(config.banks - 1, 7) if config.banks > 1 else None
    cases = [(1, addr, READ_LATENCY + PARTIAL_WAIT, "same word, next edge"),
             (1, other, READ_LATENCY, "same bank, next edge"),
             (2, other, READ_LATENCY + 1, "same bank, the edge of the merged write slot")]
    if far is not None:
        cases.append((2, far, READ_LATENCY, "other bank"))
    for offset, target, want, label in cases:
        await env.drain()
        start = env.edge + 3
        first = env.send(partial(addr), at=start)
        second = env.send(Request(False, target), at=start + offset)
        await env.drain()
        assert first.taken == start and second.taken == start + offset, f"{label}: taken at {first.taken}, {second.taken}"
        got = env.latency(second.expect)
        assert got == want, f"{label}: read takeable at n + {got}, expected n + {want}"
        env.log.info("partial write then read, %s: takeable at n + %d", label, got)
    await env.finish()


@cocotb.test()
async def test_response_buffer_backpressure(dut):
    """With rsp_ready held low the request port stops after four responses and two waiting requests."""
    env = EdacEnv(dut, seed=203, watchdog=20_000)
    await env.start()
    env.sink.ready_fn = lambda edge: False
    for index in range(12):
        env.send(Request(index % 3 == 0, env.rng.randrange(env.config.words), index))
    await env.cycles(40)
    assert len(env.takes) == 6, f"{len(env.takes)} requests taken with rsp_ready low, expected 4 + 2"
    env.sink.ready_fn = None
    await env.finish()


def latency_bound_violations(env, expects):
    """Responses later than the wait bound allows: takeable at max(n + 3, previous + 1) + 4."""
    late = []
    previous = None
    for expect in expects:
        takeable = expect.seen + 1
        limit = max(expect.taken + READ_LATENCY, previous + 1 if previous is not None else 0) + MAX_WAIT
        if takeable > limit:
            late.append((str(expect.request), expect.taken, takeable, limit))
        previous = takeable
    return late


@cocotb.test()
async def test_wait_bounds(dut):
    """Random partial-heavy traffic at full rate against starving scrub reads, then against starving
    write-backs: no response later than the bound of four waits once a request is the oldest."""
    env = EdacEnv(dut, seed=204, watchdog=120_000)
    await env.start()
    rng = env.rng
    config = env.config

    def requests(count, words):
        out = []
        for _ in range(count):
            addr = rng.choice(words)
            pick = rng.random()
            out.append(Request(False, addr) if pick < 0.3 else
                       Request(True, addr, rng.getrandbits(32), rng.randrange(16) if pick < 0.8 else 0xF))
        return out

    # scrub reads every cycle
    await env.write(SCRUB_PERIOD, 1)
    await env.write(CTRL, CTRL_SCRUB_EN | CTRL_WB_EN)
    count = len(env.expects)
    words = bank_words(config, 0, 64) + [rng.randrange(config.words) for _ in range(64)]
    await stream(env, requests(3000, words))
    late = latency_bound_violations(env, env.expects[count:])
    assert not late, f"{len(late)} responses past the bound with scrub reads, e.g. {late[:3]}"
    env.log.info("scrub phase: latency %s", env.latency_stats(env.expects[count:]))

    # write-backs of single-bit errors found by reads, scrubber off so that the model sees every read
    await env.write(CTRL, CTRL_WB_EN)
    await env.settle()
    flipped = bank_words(config, 0, 400, 600)
    for addr in flipped:
        env.memory.flip_bits(addr, rng.randrange(39))
    count = len(env.expects)
    mixed = []
    for addr in flipped:
        mixed.append(Request(False, addr))
        mixed += requests(3, bank_words(config, 0, 64))
    await stream(env, mixed)
    late = latency_bound_violations(env, env.expects[count:])
    assert not late, f"{len(late)} responses past the bound with write-backs, e.g. {late[:3]}"
    env.log.info("write-back phase: latency %s", env.latency_stats(env.expects[count:]))
    await env.finish()


@cocotb.test()
async def test_init_time(dut):
    """After reset the first request is taken at edge r + BankWords with INIT_BUSY falling at
    r + BankWords - 1; a software start with no traffic takes BankWords cycles of sweep."""
    env = EdacEnv(dut, seed=205, watchdog=40_000)
    await env.start(wait_init=False)
    config = env.config
    r = env.release
    item = env.send(Request(False, 3), at=r)
    env.read_at(r + config.bank_words - 1, STATUS)
    env.read_at(r + config.bank_words + 1, STATUS)
    await env.drain(stuck=config.bank_words + 100)
    assert item.taken == r + config.bank_words, f"first request taken at edge r + {item.taken - r}"
    busy = [record.got & 1 for record in env.apb_records if record.addr == STATUS]
    assert busy == [1, 0], f"INIT_BUSY read {busy} at edges r + BankWords - 1 and + 1"

    await env.write(CTRL, CTRL_INIT_START | CTRL_WB_EN | CTRL_SCRUB_EN)
    start = env.init_started
    item = env.send(Request(False, 3), at=start + 1)
    await env.drain(stuck=config.bank_words + 100)
    sweep = item.taken - start
    env.log.info("software start at edge %d, first request taken %d cycles later", start, sweep)
    assert config.bank_words + 1 <= sweep <= config.bank_words + 3, \
        f"request port back {sweep} cycles after the start, expected a sweep of {config.bank_words} cycles"
    await env.finish()


@cocotb.test()
async def test_starvation(dut):
    """Under partial writes at full rate in one bank, a write-back is written and a scrub read
    issues within ScrubStarve + 3 cycles, and each did wait until it starved."""
    env = EdacEnv(dut, seed=206, watchdog=60_000)
    await env.start()
    rng = env.rng
    config = env.config
    bound = config.scrub_starve + 3
    await env.write(CTRL, CTRL_WB_EN)

    def partials(count, first):
        return [Request(True, addr, rng.getrandbits(32), rng.randrange(1, 15))
                for addr in bank_words(config, 0, count, first)]

    # WRITE-BACK
    target = config.address(0, 1000)
    original = env.memory.read(target)
    env.memory.flip_bits(target, 12)
    written = []
    env.watchers.append(lambda edge: written.append(edge) if not written and env.memory.read(target) == original
                        else None)
    start = env.edge + 3
    read = env.send(Request(False, target), at=start)
    for request in partials(2 * bound + 40, 0):
        env.send(request)
    await env.drain()
    loaded = read.expect.seen
    assert written, "the write-back was never written"
    wait = written[0] - loaded
    env.log.info("write-back loaded at edge %d, written at %d: %d cycles", loaded, written[0], wait)
    assert wait <= bound, f"write-back written {wait} cycles after it was loaded, bound {bound}"
    assert wait >= config.scrub_starve, f"write-back written after {wait} cycles, before it starved"
    await env.settle()

    # SCRUB READ
    period = 400
    await env.write(SCRUB_PERIOD, period)
    await env.write(CTRL, CTRL_WB_EN | CTRL_SCRUB_EN)
    samples = []
    idle_start = env.edge
    await env.poll(SCRUB_POSITION, 3 * period + 20, samples)
    idle = value_steps(samples, idle_start)
    assert len(idle) >= 2, f"the scrubber stepped {len(idle)} times in {3 * period} cycles at period {period}"
    low = max(early - index * period for index, (early, late, _) in enumerate(idle))
    high = min(late - index * period for index, (early, late, _) in enumerate(idle))
    assert low <= high, f"idle scrub steps are not {period} cycles apart: {idle}"

    busy_start = env.edge
    for request in partials(period * 4 // 2 + 80, 100):
        env.send(request)
    await env.poll(SCRUB_POSITION, 4 * period, samples)
    await env.drain()
    starved = 0
    for early, late, position in value_steps(samples, busy_start):
        index = round((early - low) / period)
        delay_low, delay_high = early - (high + index * period), late - (low + index * period)
        env.log.info("scrub step to %#06x at edges %d..%d, %d..%d cycles after the idle schedule",
                     position, early, late, delay_low, delay_high)
        assert delay_low <= bound, f"scrub read issued {delay_low} or more cycles late, bound {bound}"
        previous = (position - 1) % config.words
        if config.bank(previous) == 0:
            assert delay_high >= config.scrub_starve - 1, \
                f"scrub read of bank 0 issued after {delay_high} cycles under full-rate partial writes"
            starved += 1
    assert starved, "no scrub read of bank 0 met the partial writes"
    await env.finish()


@cocotb.test()
async def test_starving_costs_one_cycle(dut):
    """A write-back and then a scrub read that starve behind full-rate reads of their bank each
    cost the host one cycle."""
    env = EdacEnv(dut, seed=207, watchdog=40_000)
    await env.start()
    rng = env.rng
    config = env.config
    length = 2 * config.scrub_starve + 60

    # WRITE-BACK
    await env.write(CTRL, CTRL_WB_EN)
    target = config.address(0, 1500 % config.bank_words)
    env.memory.flip_bits(target, rng.randrange(39))
    others = [addr for addr in bank_words(config, 0, length + 1, 200) if addr != target][:length]
    items = await stream(env, [Request(False, target)] + [Request(False, addr) for addr in others])
    span = items[-1].taken - items[0].taken + 1
    env.log.info("%d reads with a starving write-back took %d cycles", len(items), span)
    assert items[0].expect.corrected == 1
    assert span == len(items) + 1, f"{len(items)} reads took {span} cycles, expected one lost to the write-back"
    await env.settle()

    # SCRUB READ
    period = config.scrub_starve + 40
    await env.write(CTRL, 0)
    await env.write(SCRUB_PERIOD, period)
    position = await env.read(SCRUB_POSITION)
    bank = config.bank(position)
    addresses = bank_words(config, bank, period + config.scrub_starve + 30, 300)
    start = env.edge + 2
    items = [env.send(Request(False, addr), at=start) for addr in addresses]
    env.write_at(start + 4, CTRL, CTRL_SCRUB_EN)
    await env.drain(quiet=2)
    await env.write(CTRL, 0)
    span = items[-1].taken - items[0].taken + 1
    env.log.info("%d reads of bank %d with a starving scrub read took %d cycles", len(items), bank, span)
    assert span == len(items) + 1, f"{len(items)} reads took {span} cycles, expected one lost to the scrub read"
    moved = await env.read(SCRUB_POSITION)
    assert moved != position, "the scrub read never issued"
    await env.finish()
