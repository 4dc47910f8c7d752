import cocotb
from apb_watch import ApbWatch

from dn_env import DnEnv
from dn_model import AGE_PERIOD, EOP, EXPIRIES, tag_chars

PERIOD_TICKS = 4
SWEEP = range(-6, 7)
READ_SPACING = 2  # cycles between the setup phases of back-to-back reads


async def poll(env, watch, addr, end):
    """Read `addr` back to back until `end`. Returns (setup cycle, value) of every read."""
    reads = []
    while env.cycle < end:
        count = len(watch.transfers)
        value = await env.read(addr, check=False)
        reads.append((watch.transfers[count].setup, value))
    return reads


@cocotb.test()
async def test_aging_schedule(dut):
    """Aging steps every AGE_PERIOD ticks of AgeTickCycles from reset; a new period applies at the next step."""
    env = DnEnv(dut, seed=801, watchdog=20000)
    await env.start()
    watch = ApbWatch(env)
    remote = env.node(130)

    for period in (16, 3, 1, 7):
        await env.write(AGE_PERIOD, period)
        await env.next_age_step()
        assert env.model.age_period == period
        await env.cycles(10)
        item = remote.packet([1], nets=(0,))[0]
        await env.until(lambda: item.end_cycle is not None, limit=200)
        await env.cycles(4)
        # the entry is aged at the next step and freed at the one after
        first = await env.next_age_step()
        length = period * env.config.age_tick_cycles
        expiries = len(env.expiry_steps)
        reads = await poll(env, watch, EXPIRIES, first + length + 20)
        assert len(env.expiry_steps) == expiries + 1, env.expiry_steps[expiries:]
        freed = env.expiry_steps[-1][0]
        before = [cycle for cycle, value in reads if value == env.model.reg("EXPIRIES") - 1]
        after = [cycle for cycle, value in reads if value == env.model.reg("EXPIRIES")]
        assert before and after, reads
        env.log.info("AGE_PERIOD %d: model step in cycle %d, EXPIRIES moved between reads set up in %d and %d",
                     period, freed, before[-1], after[0])
        # a read samples in its setup cycle, so one set up in the step's own cycle sees the old count
        assert before[-1] <= freed < after[0] <= freed + READ_SPACING, (freed, before[-1], after[0])
        assert freed - first == length
    await env.finish()


@cocotb.test()
async def test_verdict_and_step_same_cycle(dut):
    """A verdict and an aging step in the same cycle act in that order: a hit frees an aged entry before
    the step would, and an entry written then keeps its age bit clear.

    Sweep 1 moves a twin's EOP across the step that frees its entry; sweep 2 moves a first copy's
    EOP across the step that would age it. The offsets that end in a drop must be all up to one
    cycle in sweep 1 and all from one cycle in sweep 2, the same cycle in both, and every outcome
    must be the model's, whose verdicts come two cycles after the EOP. Sweep 3 repeats sweep 1
    with a copy on the other network whose EOP comes in the twin's cycle and wins the grant, so
    the twin's verdict comes one cycle later and the last offset that drops is one lower."""
    env = DnEnv(dut, seed=802, watchdog=60000)
    await env.start()
    await env.write(AGE_PERIOD, PERIOD_TICKS)
    length = PERIOD_TICKS * env.config.age_tick_cycles
    node = env.model.node_addr
    sequence = 0
    outcomes = {1: {}, 2: {}, 3: {}}
    predicted = {1: {}, 2: {}, 3: {}}

    for sweep in (1, 2, 3):
        for offset in SWEEP:
            sequence += 1
            chars = [*tag_chars(node, 140, sequence), EOP]
            step = await env.next_age_step()
            if sweep == 1:
                first = env.copy_at(0, chars, step + 20)
                twin = env.copy_at(1, chars, step + 2 * length + offset)
            elif sweep == 3:
                # B is served last, so A goes first when both ask in one cycle
                first = env.copy_at(0, chars, step + 20)
                env.copy_at(1, [*tag_chars(node, 141, sequence), EOP], step + 2 * length - 30)
                rival = env.copy_at(0, [*tag_chars(node, 142, sequence), EOP], step + 2 * length + offset)
                twin = env.copy_at(1, chars, step + 2 * length + offset)
            else:
                first = env.copy_at(0, chars, step + length + offset)
                twin = env.copy_at(1, chars, step + 2 * length + 20)
            delivered = len(env.host_sink.packets)
            await env.until(lambda: twin.end_cycle is not None, limit=4 * length)
            await env.cycles(20)
            assert first.end_cycle == first.cycles[0] + len(chars) - 1 and twin.end_cycle - twin.cycles[0] == len(chars) - 1, \
                "a copy was held back, so its EOP missed its cycle"
            copies = [chars2 for chars2, *_ in env.host_sink.packets[delivered:] if chars2 == chars]
            outcomes[sweep][offset] = "dropped" if len(copies) == 1 else "again"
            predicted[sweep][offset] = "dropped" if twin.copy.outcome == "twin" else "again"
            assert len(copies) in (1, 2), copies
            if sweep == 3:
                assert rival.end_cycle == twin.end_cycle, "the rival's EOP missed the twin's cycle"

    env.log.info("sweep 1 (twin across the freeing step): %s", outcomes[1])
    env.log.info("sweep 2 (first copy across the aging step): %s", outcomes[2])
    env.log.info("sweep 3 (sweep 1, the twin granted a cycle late): %s", outcomes[3])
    dropped_1 = [offset for offset in SWEEP if outcomes[1][offset] == "dropped"]
    dropped_2 = [offset for offset in SWEEP if outcomes[2][offset] == "dropped"]
    assert dropped_1 and dropped_1 == list(range(SWEEP[0], dropped_1[-1] + 1)), outcomes[1]
    assert dropped_2 and dropped_2 == list(range(dropped_2[0], SWEEP[-1] + 1)), outcomes[2]
    assert len(dropped_1) < len(SWEEP) and len(dropped_2) < len(SWEEP), "the sweeps missed the step"
    assert dropped_1[-1] == dropped_2[0], (f"sweep 1 drops up to offset {dropped_1[-1]}, "
                                          f"sweep 2 from offset {dropped_2[0]}")
    dropped_3 = [offset for offset in SWEEP if outcomes[3][offset] == "dropped"]
    assert dropped_3 == dropped_1[:-1], outcomes[3]
    assert outcomes == predicted, f"the model has {predicted}"

    # counters: a twin dropped frees its entry without expiry, an entry passed again expires twice
    await env.cycles(3 * length)
    again = sum(outcome == "again" for sweep in outcomes.values() for outcome in sweep.values())
    dropped = 3 * len(SWEEP) - again
    assert env.model.reg("TWINS") == dropped
    assert env.model.reg("DELIVERED") == 5 * len(SWEEP) + again
    assert env.model.reg("EXPIRIES") == 2 * again + 2 * len(SWEEP)
    await env.finish()
