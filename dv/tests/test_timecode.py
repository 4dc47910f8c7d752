import cocotb

from env import Env
from model.wwk_model import PORT_ENABLE, TIMECODE
from traffic import LINKS


@cocotb.test()
async def test_timecodes(dut):
    """Use case 5: in-sequence codes reach every other up port within 4 cycles, others only set the count."""
    env = Env(dut, seed=1001, watchdog=20_000)
    await env.start()
    rng = env.rng
    count = 0

    # one code at a time
    for _ in range(60):
        source = rng.randint(1, 16)
        if rng.random() < 0.75:
            count = (count + 1) & 0x3F
        else:
            count = rng.randrange(64)
        env.send_timecodes({source: rng.randrange(4) << 6 | count})
        await env.cycles(rng.randint(1, 8))
    await env.cycles(8)
    await env.read(TIMECODE)

    # several codes in one cycle, in and out of sequence
    for _ in range(30):
        sources = rng.sample(list(LINKS), rng.randint(2, 5))
        last = env.model.last_timecode & 0x3F
        codes = {source: rng.randrange(4) << 6 | rng.choice([(last + 1) & 0x3F, rng.randrange(64)])
                 for source in sources}
        env.send_timecodes(codes)
        await env.cycles(rng.randint(5, 10))
    await env.read(TIMECODE)

    # ports that are down or disabled get nothing
    env.drop_link(4, err=False, down=300)
    env.drop_link(9, err=True, down=300)
    await env.write(PORT_ENABLE, 0x1FFFF & ~(1 << 13))
    await env.cycles(4)
    for _ in range(20):
        source = rng.choice([1, 2, 3, 16])
        env.send_timecodes({source: (env.model.last_timecode + 1) & 0x3F})
        await env.cycles(rng.randint(1, 6))

    await env.cycles(300)
    await env.read(TIMECODE)
    stats = await env.finish()
    env.log.info("%d time-codes forwarded and checked", env.tc_forwarded)
    # Without the distributor nothing may be forwarded, and any code seen fails in the env.
    assert env.tc_forwarded > 500 if env.model.timecode else env.tc_forwarded == 0
    assert not stats.get("expected")
