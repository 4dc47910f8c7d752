import cocotb

from edac_agents import random_request
from edac_env import EdacEnv
from edac_model import CTRL, CTRL_WB_EN, DISAGREE, PARITY_ERRORS, SCRUB_PERIOD
from edac_upsets import protected_registers

COUNT_DELAY = 4   # cycles from a flip to its count in the registers
SETTLE = 100      # a wait count passes its check again within ScrubStarve + 3 cycles

# PARITY CLASSES
# Each class holds registers of one kind, and one register of each is picked at random.
PARITY_CLASSES = {
    "write-back wait": "u_wait",
    "scrub wait": "u_scrub_wait",
    "CTRL": "u_regs.u_ctrl",
    "SCRUB_PERIOD": "u_regs.u_scrub_period",
}
RELOADED = {"CTRL": CTRL, "SCRUB_PERIOD": SCRUB_PERIOD}


async def flipped(env, edge, tell):
    """Let the flip at `edge` be counted, then tell the model. The interrupt pin is left unchecked
    meanwhile, because the model takes the event at once and the design a few cycles later."""
    env.check_irq_pin = False
    await env.until_edge(edge + 1)
    await env.cycles(COUNT_DELAY)
    tell()
    await env.cycles(2)
    env.check_irq_pin = True


def keep_busy(env, count=40):
    rng = env.rng
    for _ in range(count):
        env.send(random_request(rng, env.config, reads=0.4, partials=0.3))


async def start(env):
    await env.start()
    await env.write(CTRL, CTRL_WB_EN)
    env.backpressure(rsp_ready=0.8, req_gap=0.1)
    return await protected_registers(env)


@cocotb.test()
async def test_tmr_upsets(dut):
    """One flipped bit in a random replica of every TMR register of the controller, in turn,
    under random traffic: every response and stored word as the model has them, and the flip
    counted once in the DISAGREE counter of its replica."""
    env = EdacEnv(dut, seed=1101, watchdog=200_000)
    tmr, _ = await start(env)
    rng = env.rng
    if not env.config.tmr:
        keep_busy(env)
        await env.drain()
        await env.finish()
        return
    for register in rng.sample(tmr, len(tmr)):
        keep_busy(env)
        replica = rng.randrange(3)
        bit = rng.randrange(register.width)
        edge = env.edge + rng.randrange(3, 20)
        env.at(edge, lambda register=register, replica=replica, bit=bit: register.flip(replica, bit))
        await flipped(env, edge, lambda replica=replica: env.model.disagree(replica))
        count = await env.read(DISAGREE[replica])
        env.log.info("%s replica %d bit %d flipped at edge %d: DISAGREE_%d %d", register.name, replica, bit, edge,
                     replica, count)
        await env.drain()
    await env.finish()


@cocotb.test()
async def test_parity_upsets(dut):
    """One flipped bit in a random parity register of each class under random traffic: no wrong
    data and no lost or reordered response, PARITY_ERRORS counts the failed check once, and a
    failed CTRL or SCRUB_PERIOD goes back to its reset value."""
    env = EdacEnv(dut, seed=1102, watchdog=200_000)
    _, parity = await start(env)
    rng = env.rng
    if not env.config.tmr:
        keep_busy(env)
        await env.drain()
        await env.finish()
        return
    for name, suffix in PARITY_CLASSES.items():
        members = [register for register in parity if suffix in register.path]
        assert members, f"no parity register of class {name} ({suffix})"
        register = rng.choice(members)
        keep_busy(env)
        bit = rng.randrange(register.bits)
        edge = env.edge + rng.randrange(3, 20)
        env.at(edge, lambda register=register, bit=bit: register.flip(bit))
        if name in RELOADED:
            await flipped(env, edge, lambda name=name: env.model.register_upset(RELOADED[name]))
        else:
            await flipped(env, edge, env.model.parity_error)
        count = await env.read(PARITY_ERRORS)
        await env.cycles(SETTLE)
        await env.read(PARITY_ERRORS)
        await env.drain()
        env.log.info("%s: %s bit %d flipped at edge %d, PARITY_ERRORS %d", name, register.name, bit, edge, count)
    await env.finish()
