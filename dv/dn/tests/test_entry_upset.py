import cocotb

from dn_env import DnEnv
from dn_model import EOP, IRQ_STATUS, PARITY_ERRORS
from dn_upsets import NO_TMR, flip_at

SOURCE = 0xB4
BASE = 0x3A00


def entry_of(dut, source, sequence):
    """Index of the filter entry that holds the tag, which must be held exactly once."""
    scope = dut.u_dual_net.u_filter
    places = [entry for entry in range(len(scope.parity_q))
              if int(scope.source_q[entry].value) == source and int(scope.sequence_q[entry].value) == sequence]
    assert len(places) == 1, f"tag {source:#x}/{sequence:#x} held by entries {places}"
    return places[0]


@cocotb.skipif(NO_TMR, reason="the build without TMR keeps no parity on the filter entries")
@cocotb.test()
async def test_entry_tag_upset(dut):
    """Bit 0 of the sequence number in the entry of an orphan (T0) flipped, so that the entry holds the
    tag of a first copy (T1) with failing parity. Flipped with the filter idle, and while T1's check
    waits for the arbiter: T1 is committed once and counted in PARITY_ERRORS, its twin is dropped, and
    T0's twin passes again, the one duplicate the upset may cause. Flipped after T1 was committed into
    an entry of its own: the good entry wins, T1's twin is dropped and both entries are freed."""
    env = DnEnv(dut, seed=1101, watchdog=40000)
    await env.start()
    remote = env.node(SOURCE)
    others = env.node(0x46)

    for trial, case in enumerate(("idle", "waiting", "good entry too")):
        sequence = BASE + 4 * trial
        t0 = remote.packet([trial, 0], nets=(0,), sequence=sequence)[0]
        await env.drain(quiet=8)
        entry = entry_of(dut, SOURCE, sequence)
        assert env.model.filter.index((SOURCE, sequence)) == entry, "the model's ring is not the design's"
        t1_chars = [*remote.tag(), trial, 1, EOP]
        assert t1_chars[2:4] == [(sequence ^ 1) >> 8, (sequence ^ 1) & 0xFF]
        parity = env.model.reg("PARITY_ERRORS")

        def flip(entry=entry, sequence=sequence):
            handle = dut.u_dual_net.u_filter.sequence_q[entry]
            handle.value = int(handle.value) ^ 1
            env.model.filter.upset(entry, (SOURCE, sequence ^ 1))

        if case == "idle":
            flip_at(env, env.cycle + 1, "u_filter", flip)
            await env.cycles(4)
            t1 = env.inject(0, t1_chars)
        elif case == "waiting":
            # B served last, so the rival on A wins the grant and T1's check waits a cycle
            others.packet([], nets=(1,))
            await env.drain(quiet=8)
            eop = env.cycle + 40
            env.copy_at(0, [*others.tag(), 9, EOP], eop)
            others.sequence += 1
            t1 = env.copy_at(1, t1_chars, eop)
            flip_at(env, eop + 1, "u_filter", flip)
        else:
            t1 = env.inject(0, t1_chars)
            await env.drain(quiet=8)
            flip_at(env, env.cycle + 1, "u_filter", flip)
            await env.cycles(4)
        await env.drain(quiet=8)
        if case == "waiting":
            assert t1.end_cycle == eop and t1.copy.judged == eop + 3, "T1's check did not wait for the rival's"

        t1_twin = env.inject(1 - t1.copy.net, t1_chars)
        await env.drain(quiet=8)
        t0_twin = env.inject(1, t0.chars)
        await env.drain(quiet=8)
        remote.sequence = sequence + 2

        env.log.info("%s: PARITY_ERRORS +%d, T1 %s, its twin %s, T0's twin %s", case,
                     env.model.reg("PARITY_ERRORS") - parity, t1.copy.outcome, t1_twin.copy.outcome,
                     t0_twin.copy.outcome)
        assert env.model.reg("PARITY_ERRORS") == parity + 1
        assert t1.copy.outcome == "commit" and t1_twin.copy.outcome == "twin"
        assert env.times_delivered(t1_chars) == 1, "T1 lost or repeated"
        assert t0_twin.copy.outcome == "commit" and env.times_delivered(t0.chars) == 2
        await env.read(PARITY_ERRORS)

    assert env.model.reg("IRQ_STATUS") & 1 << 1
    await env.read(IRQ_STATUS)
    await env.finish()
