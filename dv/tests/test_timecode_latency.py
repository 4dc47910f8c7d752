from collections import Counter

import cocotb

from builds import build_options, check_build
from env import TIMECODE_DEADLINE, Env
from model.wwk_model import OP_READ, PORT_ENABLE, TIMECODE
from traffic import LINKS, command, path_packet, payload, random_route

COUNT_MASK = 0x3F


class LatencyProbe:
    """Wraps the environment's time-code check to keep every forwarding latency and to
    count the cycles in which any time-code output is driven."""

    def __init__(self, env):
        self.env = env
        self.latencies = Counter()
        self.per_port = Counter()
        self.worst = 0
        self.driven_cycles = 0
        self.presented = 0
        self.sources = Counter()
        check_out = env.timecodes_out
        take_in = env.timecodes_in

        def timecodes_out(cycle, codes):
            for port in codes:
                pending = env.tc_pending[port]
                if pending:
                    latency = cycle - pending[0][1]
                    self.latencies[latency] += 1
                    self.worst = max(self.worst, latency)
                    self.per_port[port] += 1
            check_out(cycle, codes)

        def timecodes_in(cycle, codes):
            self.presented += len(codes)
            self.sources.update(codes)
            take_in(cycle, codes)

        env.timecodes_out = timecodes_out
        env.timecodes_in = timecodes_in
        env.bank.at(env.cycle + 1, self._tick)

    def _tick(self):
        self.env.bank.at(self.env.cycle + 1, self._tick)
        valid = str(self.env.dut.tc_valid_out.value)
        code = str(self.env.dut.tc_code_out.value)
        if valid.strip("0") or code.strip("0"):
            self.driven_cycles += 1


def next_code(env, rng):
    return rng.randrange(4) << 6 | (env.model.last_timecode + 1) & COUNT_MASK


def background(env, rng):
    for port in LINKS:
        if len(env.codec(port).queue) < 2:
            env.send(port, path_packet(random_route(rng, rng.randint(1, 16)), payload(rng, 0, 60)))


@cocotb.test()
async def test_timecode_latency(dut):
    """In-sequence codes reach every other up and enabled port within 4 cycles, others are only counted."""
    env = Env(dut, seed=1601, watchdog=40_000, **build_options())
    await env.start()
    _, timecode = await check_build(env)
    probe = LatencyProbe(env)
    rng = env.rng
    env.backpressure(ready=0.8, gap=0.1)

    # ONE CODE AT A TIME, UNDER TRAFFIC
    for _ in range(80):
        background(env, rng)
        env.send_timecodes({rng.randint(1, 16): next_code(env, rng)})
        await env.cycles(rng.randint(1, 6))
    await env.cycles(8)
    await env.read(TIMECODE)

    # A CODE EVERY CYCLE
    # Each source in turn sends the next count, so the distributor takes a new code while
    # the previous one is still on its way out.
    sources = list(LINKS)
    rng.shuffle(sources)
    start = env.cycle + 2
    count = env.model.last_timecode & COUNT_MASK
    for step in range(64):
        count = (count + 1) & COUNT_MASK
        env.send_timecodes({sources[step % 16]: rng.randrange(4) << 6 | count}, cycle=start + step)
    await env.cycles(64 + 8)
    await env.read(TIMECODE)

    # OUT OF SEQUENCE
    # A code that does not follow only moves the count, and the code after it is judged
    # against the new count.
    for _ in range(30):
        last = env.model.last_timecode & COUNT_MASK
        skip = rng.choice([2, 3, 10, 32, 63, 0])
        env.send_timecodes({rng.randint(1, 16): rng.randrange(4) << 6 | (last + skip) & COUNT_MASK})
        await env.cycles(rng.randint(2, 6))
        await env.read(TIMECODE)
        env.send_timecodes({rng.randint(1, 16): next_code(env, rng)})
        await env.cycles(rng.randint(2, 6))

    # SEVERAL SOURCES IN ONE CYCLE
    for _ in range(30):
        last = env.model.last_timecode & COUNT_MASK
        codes = {port: rng.randrange(4) << 6 | rng.choice([(last + 1) & COUNT_MASK, rng.randrange(64)])
                 for port in rng.sample(list(LINKS), rng.randint(2, 6))}
        env.send_timecodes(codes)
        await env.cycles(rng.randint(5, 8))
    await env.read(TIMECODE)

    # DISABLED AND DOWN PORTS
    await env.drain(quiet=32)
    disabled = rng.sample(list(LINKS), 3)
    down = rng.sample([port for port in LINKS if port not in disabled], 2)
    await env.write(PORT_ENABLE, 0x1FFFF & ~sum(1 << port for port in disabled))
    for port in down:
        env.drop_link(port, err=port == down[0], down=400)
    await env.cycles(8)
    for _ in range(40):
        source = rng.choice(list(LINKS))
        env.send_timecodes({source: next_code(env, rng)})
        await env.cycles(rng.randint(1, 5))
    await env.cycles(8)
    usable = [port for port in LINKS if port not in disabled + down]
    env.send(rng.choice(usable), command([rng.choice(usable)], OP_READ, TIMECODE))
    await env.read(TIMECODE)
    await env.cycles(400)
    await env.write(PORT_ENABLE, 0x1FFFF)

    stats = await env.finish()
    await env.read(TIMECODE)
    env.log.info("%d codes presented from %d sources, %d forwarded, latency histogram %s, worst %d cycles "
                 "(limit %d)", probe.presented, len(probe.sources), env.tc_forwarded,
                 dict(sorted(probe.latencies.items())), probe.worst, TIMECODE_DEADLINE)
    env.log.info("scoreboard %s", stats)
    assert probe.presented > 300 and len(probe.sources) == 16, (probe.presented, probe.sources)

    if timecode:
        assert probe.worst <= TIMECODE_DEADLINE, probe.latencies
        assert env.tc_forwarded > 2000 and len(probe.per_port) == 16, (env.tc_forwarded, probe.per_port)
    else:
        # the build without time-codes forwards nothing, and the model predicts nothing
        env.log.info("build without time-codes: tc outputs driven in %d cycles", probe.driven_cycles)
        assert env.tc_forwarded == 0 and probe.driven_cycles == 0, (env.tc_forwarded, probe.driven_cycles)
        assert env.model.reg_read(TIMECODE)[0] == 0
