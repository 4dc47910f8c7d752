import cocotb

from env import Env, at_risk
from traffic import EEP, EOP, LINKS, payload

LINK_STATUS = 0x008
TIMEOUT_LIMIT = 0x010
INVALID_FLAGS = 0x044
AGING_LIMIT = 4

# ports, delete, high priority
GROUPS = (
    ((1, 2, 3, 4), True, False),
    ((3, 4, 5, 6), False, True),
    ((5, 6, 7, 8), True, False),
    ((7, 8, 9, 10), True, True),
    ((9, 10, 11, 12), False, False),
    ((11, 12, 13, 14), True, True),
    ((13, 14, 15, 16), True, False),
    ((15, 16, 1, 2), False, True),
    ((2, 6, 10, 14), True, True),
    ((4, 8, 12, 16), True, False),
    ((1, 3, 5, 7, 9, 13), True, False),
    ((5,), True, True),
)
FLAKY = {2101: (8, 13), 2105: (2, 11)}  # by seed, the only links that drop

# Cycles from a header on rx to its request in the wait list, and from a grant to the first
# character valid on tx, with no contention. An output still holding the previous tail can
# delay the first character by TX_SLACK more.
PATH_ENTRY = 1
LOGICAL_ENTRY = 4
GRANT_TO_TX = 2
TX_SLACK = 1


class GroupEnv(Env):
    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.link_events = []  # (cycle, port, up)
        self.items = {}        # (source, sequence) -> RxItem

    def link_changed(self, port, up):
        self.link_events.append((self.cycle, port, up))
        super().link_changed(port, up)

    def send_tagged(self, source, header, sequence, body, **options):
        chars = [header, source, sequence & 0xFF, *body, options.pop("end", EOP)]
        item = self.send(source, chars, **options)
        self.items[(source, sequence & 0xFF)] = item
        return item


def tag(chars):
    """(source, sequence) from the first characters a packet leaves with, or None."""
    start = 1 if chars and chars[0] > 16 else 0
    if len(chars) < start + 2 or max(chars[start:start + 2]) > 0xFF:
        return None
    return tuple(chars[start:start + 2])


def departures(env):
    """Every packet seen on tx by its tag: a list of (first_valid, port, record)."""
    seen = {}
    for port in LINKS:
        for record in env.tx_log[port]:
            key = tag(record.chars)
            if key is not None:
                seen.setdefault(key, []).append((record.first_valid, port, record))
    return seen


async def load_groups(env):
    headers = env.rng.sample(range(32, 255), len(GROUPS))
    for header, (ports, delete, high) in zip(headers, GROUPS):
        await env.set_entry(header, ports, delete=delete, high=high)
    return headers


def random_backpressure(env, ports=LINKS):
    rng = env.rng
    for port in ports:
        env.backpressure(ready=rng.choice([1.0, 0.8, 0.6, 0.4]), gap=rng.choice([0.0, 0.1, 0.3]), ports=[port])


def waiting_profile(env, seen):
    """Requests waiting for a grant, per cycle, estimated from the codec logs.

    A request waits from its header, or from the previous end marker of its input, until
    GRANT_TO_TX cycles before its first character appears on tx.
    """
    changes = {}
    for source in LINKS:
        previous_end = 0
        items = sorted((item for (src, _), item in env.items.items() if src == source and item.start_cycle),
                       key=lambda item: item.start_cycle)
        for item in items:
            key = (source, item.chars[2])
            start = max(item.start_cycle, previous_end)
            previous_end = item.end_cycle or previous_end
            if key not in seen:
                continue
            end = min(first for first, _, _ in seen[key]) - GRANT_TO_TX
            if end > start:
                changes[start] = changes.get(start, 0) + 1
                changes[end] = changes.get(end, 0) - 1
    level = peak = area = 0
    last = None
    for cycle in sorted(changes):
        if last is not None:
            area += level * (cycle - last)
        level += changes[cycle]
        peak = max(peak, level)
        last = cycle
    span = (max(changes) - min(changes)) if changes else 1
    return peak, area / span


def audit_losses(env, seen, vanished):
    """Every packet that never left must have lost a link of its mask while the router held it."""
    drops = [(cycle, port) for cycle, port, up in env.link_events if not up]
    for entry in vanished:
        key = tag(entry.packet.chars)
        item = env.items.get(key) if key else None
        if item is None or item.start_cycle is None:
            raise AssertionError(f"a lost packet cannot be traced to what was sent: {entry}")

        # A younger packet of the same input on tx shows that this one had left the input.
        later = []
        for (source, sequence), found in seen.items():
            other = env.items.get((source, sequence))
            if source == entry.packet.src and other is not None and (other.start_cycle or 0) > item.start_cycle:
                later += [first for first, _, _ in found]
        until = min(later, default=env.cycle)
        if not any(item.start_cycle <= cycle <= until and port in entry.packet.ports for cycle, port in drops):
            raise AssertionError(f"{entry} never left, but no port of its mask lost its link between "
                                 f"cycles {item.start_cycle} and {until}")


@cocotb.test()
@cocotb.parametrize(seed=list(FLAKY))
async def test_groups_links_dropping(dut, seed):
    """Overlapping groups at both priorities while links drop on both sides, then strict traffic."""
    env = GroupEnv(dut, seed=seed, watchdog=60_000)
    await env.start()
    flaky = FLAKY[seed]
    rng = env.rng
    await env.write(TIMEOUT_LIMIT, 0)
    headers = await load_groups(env)
    random_backpressure(env)

    # TRAFFIC WITH LINK DROPS
    env.flags = at_risk(flaky, may_cut=True)
    cut_planned = 0
    for source in LINKS:
        for sequence in range(24):
            header = rng.choice(headers) if rng.random() < 0.8 else rng.randint(1, 16)
            options = {"delay": rng.randint(0, 6)}
            if source in flaky and rng.random() < 0.35:
                options.update(cut_after=rng.randint(1, 30), cut_err=rng.random() < 0.5, cut_down=rng.randint(1, 40))
                cut_planned += 1
            env.send_tagged(source, header, sequence, payload(rng, 0, 60), **options)

    drops = 0
    while env.busy():
        await env.cycles(rng.randint(20, 100))
        env.drop_link(rng.choice(flaky), err=rng.random() < 0.5, down=rng.choice([1, 2, rng.randint(3, 80)]))
        drops += 1
        if drops % 8 == 0:
            random_backpressure(env)
    stats = await env.finish()

    seen = departures(env)
    peak, mean = waiting_profile(env, seen)
    vanished = env.board.outstanding()
    cut_on_tx = [(port, record) for port in LINKS for record in env.tx_log[port] if record.cut]
    cut_on_rx = sum(1 for _, _, cut, _ in env.rx_log if cut)
    env.log.info("%d link drops on ports %s, %d packets cut on rx (%d planned), %d cut on tx, %d never left",
                 drops, flaky, cut_on_rx, cut_planned, len(cut_on_tx), len(vanished))
    env.log.info("requests waiting for a grant: peak %d, mean %.1f", peak, mean)
    env.log.info("scoreboard %s", stats)
    assert all(port in flaky for port, _ in cut_on_tx), cut_on_tx
    assert drops > 20 and cut_on_rx > 5 and cut_on_tx, (drops, cut_on_rx, len(cut_on_tx))
    assert stats["exact"] + stats.get("cut", 0) + len(vanished) == env.board.stats["expected"], stats
    audit_losses(env, seen, vanished)
    assert peak >= 8, f"contention too light: at most {peak} requests waited at once"

    # STRICT TRAFFIC ON EVERY GROUP
    env.flags = lambda packet, item: {}
    await env.cycles(100)
    before = stats["exact"]
    for source in LINKS:
        for sequence, header in enumerate(headers, start=100):
            env.send_tagged(source, header, sequence, payload(rng, 0, 20))
    stats = await env.finish()
    assert stats["exact"] - before == 16 * len(headers), stats
    await env.check_registers([LINK_STATUS, INVALID_FLAGS])


@cocotb.test()
async def test_groups_contention(dut):
    """Sixteen inputs crowd onto overlapping groups of eight ports at both priorities."""
    env = GroupEnv(dut, seed=2102, watchdog=60_000)
    await env.start()
    rng = env.rng
    await env.write(TIMEOUT_LIMIT, 0)
    crowded = [header for header, (ports, _, _) in zip(await load_groups(env), GROUPS) if max(ports) <= 8]
    random_backpressure(env)

    for source in LINKS:
        for sequence in range(14):
            if rng.random() < 0.8:
                header = rng.choice(crowded)
            else:
                header = rng.randint(1, 8)
            end = EEP if rng.random() < 0.05 else EOP
            env.send_tagged(source, header, sequence, payload(rng, 0, 50), end=end, delay=rng.randint(0, 3))
    while env.busy():
        await env.cycles(200)
        random_backpressure(env, range(1, 9))
    stats = await env.finish()

    seen = departures(env)
    peak, mean = waiting_profile(env, seen)
    env.log.info("requests waiting for a grant: peak %d, mean %.1f; scoreboard %s", peak, mean, stats)
    assert stats["exact"] == env.board.stats["expected"] == 16 * 14, stats
    assert mean >= 6, f"contention too light: {mean:.1f} requests waited on average"
    await env.check_registers([INVALID_FLAGS])


# High-priority streams as {source: (port, shortest, longest)}. The low-priority packets
# come from inputs 9 to 11 and go to port 5.
STARVATION = {
    "two": {1: (5, 40, 60), 2: (5, 40, 60)},
    "three": {1: (5, 20, 60), 2: (5, 20, 60), 3: (5, 20, 60)},
    "six": {source: (5, 12, 40) for source in range(1, 7)},
    "elsewhere": {1: (5, 60, 80), 2: (5, 60, 80), 3: (6, 0, 4), 4: (6, 0, 4), 7: (6, 0, 4)},
}
LOW_SOURCES = (9, 10, 11)


def tag_seen(env, port, key):
    return any(tag(record.chars) == key for record in env.tx_log[port])


@cocotb.test()
@cocotb.parametrize(case=list(STARVATION))
async def test_low_priority_bound(dut, case):
    """A low-priority request to a port fed back to back by high-priority streams is served within the aging bound."""
    env = GroupEnv(dut, seed=2103, watchdog=40_000)
    await env.start()
    rng = env.rng
    streams = STARVATION[case]
    high = {5: 33, 6: 34}
    for port, header in high.items():
        await env.set_entry(header, [port], delete=True, high=True)

    # Grants to high-priority requests while the low one waits promote it after AGING_LIMIT.
    # Until then the streams on its port can pass it, and after it only requests older than
    # it, one per stream input at most. One more can start on tx after its header while
    # granted before its request entered the list, since high packets are longer than that
    # window.
    on_port = sum(1 for port, _, _ in streams.values() if port == 5)
    bound = max(AGING_LIMIT, on_port - 1) + 1

    # The low request enters the list at the latest after every stream input's request of
    # the same cycle, and a high request at the earliest LOGICAL_ENTRY after its header.
    entry = PATH_ENTRY + len(streams)

    for source, (port, shortest, longest) in streams.items():
        for sequence in range(60):
            env.send_tagged(source, high[port], sequence, payload(rng, shortest, longest))
    await env.cycles(80)

    results = []
    for index, low in enumerate(LOW_SOURCES):
        key = (low, 200 + index)
        item = env.send_tagged(low, 5, 200 + index, payload(rng, 4, 8))
        await env.until(lambda: tag_seen(env, 5, key), step=2, limit=4000)
        low_first = next(record.first_valid for record in env.tx_log[5] if tag(record.chars) == key)
        start = item.start_cycle

        # COUNT BOUND
        passed = [record for record in env.tx_log[5] if start < record.first_valid < low_first]

        # ORDER AFTER PROMOTION
        counted = sorted(record.first_valid for port in high for record in env.tx_log[port]
                         if start + entry < record.first_valid - GRANT_TO_TX - TX_SLACK
                         and record.first_valid < low_first)
        younger = []
        if len(counted) >= AGING_LIMIT:
            # one cycle more for the select stage that was already under way
            promoted = counted[AGING_LIMIT - 1] - GRANT_TO_TX + 1
            for record in passed:
                source_item = env.items.get(tag(record.chars))
                if (record.first_valid - GRANT_TO_TX - TX_SLACK > promoted and source_item is not None
                        and source_item.start_cycle + LOGICAL_ENTRY > start + entry):
                    younger.append((tag(record.chars), source_item.start_cycle, record.first_valid))
        results.append((low, len(passed), younger))
        env.log.info("%s: low packet of input %d, header in cycle %d, first on tx in cycle %d, "
                     "%d high packets passed it (bound %d), %d high grants counted, younger ones after "
                     "promotion %s", case, low, start, low_first, len(passed), bound, len(counted), younger)
        await env.cycles(rng.randint(20, 80))

    for source in streams:
        env.codec(source).queue.clear()
    stats = await env.finish()
    assert stats["exact"] == env.board.stats["expected"], stats
    for low, passed, younger in results:
        assert passed <= bound, f"{case}: {passed} high packets passed the low packet of input {low}, bound {bound}"
        assert not younger, f"{case}: younger high packets passed the promoted low packet of input {low}: {younger}"

