import cocotb

from env import Env
from model.wwk_model import ID, IRQ_ENABLE, PORT_ENABLE, SCRUB_PERIOD, TIMEOUT_LIMIT, TIMEOUT_PRESCALE
from traffic import EOP, LINKS, path_packet, payload, random_route

REGISTERS = (ID, PORT_ENABLE, TIMEOUT_PRESCALE, TIMEOUT_LIMIT, SCRUB_PERIOD, IRQ_ENABLE)


def cut_by_reset(packet, item):
    return {"may_cut": True, "may_vanish": True}


def random_traffic(env, packets, longest=300):
    rng = env.rng
    for port in LINKS:
        for _ in range(packets):
            env.send(port, path_packet(random_route(rng, rng.randint(1, 16)), payload(rng, 0, longest)))


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A reset under traffic drops what is inside, and the router then works from reset values."""
    env = Env(dut, seed=601, watchdog=60_000)
    await env.start()
    await env.write(TIMEOUT_PRESCALE, 123)
    await env.write(SCRUB_PERIOD, 7)
    await env.write(IRQ_ENABLE, 0x3F)
    await env.write(PORT_ENABLE, 0x1FFFF & ~(1 << 6))

    for round_number in range(3):
        env.flags = cut_by_reset
        env.backpressure(ready=0.7, gap=0.1)
        random_traffic(env, 6)
        await env.cycles(env.rng.randint(300, 900))
        await env.reset(cycles=env.rng.randint(1, 6))
        retired = env.retired[-1].stats
        env.log.info("round %d: reset in cycle %d after %s", round_number, env.cycle, dict(retired))
        assert retired["exact"] > 0

        await env.check_registers(REGISTERS)
        env.flags = lambda packet, item: {}
        random_traffic(env, 3, longest=100)
        stats = await env.finish()
        assert stats["exact"] == stats["expected"] == 48, stats


@cocotb.test()
async def test_reset_first_cycle(dut):
    """Characters, an APB write and a time-code offered in the first cycle after reset are taken once."""
    env = Env(dut, seed=602, watchdog=20_000)
    await env.start()

    for attempt in range(3):
        for port in LINKS:
            codec = env.codec(port)
            codec.offer_in_reset = True
            env.send(port, [(port + attempt) % 16 + 1, attempt, port, EOP])

        # the setup phase of this write falls in the first cycle after reset
        value = 0x100 + attempt

        def first_access(value=value):
            error = env.model.reg_write(TIMEOUT_PRESCALE, value)
            env.apb.write_nowait(TIMEOUT_PRESCALE, value, error_expected=bool(error))
            env.send_timecodes({attempt + 4: 0x81})

        env.bank.on_release.append(first_access)
        await env.reset(cycles=3 + attempt, clear_queues=False)
        released = env.cycle
        for codec in env.bank.ports.values():
            codec.offer_in_reset = False
        await env.apb.wait()
        await env.read(TIMEOUT_PRESCALE)

        stats = await env.finish()
        assert stats["exact"] == 16, stats
        expected_codes = 15 * (attempt + 1) if env.model.timecode else 0
        assert env.tc_forwarded == expected_codes, env.tc_forwarded
        starts = sorted(item.start_cycle for _, _, _, item in env.rx_log[-16:])
        env.log.info("reset released in cycle %d, headers taken in cycles %d to %d",
                     released, starts[0], starts[-1])
        assert starts[0] > released
