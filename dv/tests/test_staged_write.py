import cocotb
from cocotb.triggers import FallingEdge

from apb_watch import ApbWatch
from env import Env
from table_ram import TableRam
from traffic import EOP, LINKS, entry_value, payload, table_address
from upsets import TABLE_WORD_BITS, PlainFlop, check_counters, register_at, scope_flop, tmr_registers

SCRUB_PERIOD = 0x014
ECC_CORRECTED = 0x034
ECC_UNCORRECTABLE = 0x038
ECC_LAST_INDEX = 0x03C
INVALID_FLAGS = 0x044
TABLE_WORDS = 224


async def table_write_at_release(env, addr, value, cycles=3):
    """Reset, and issue an APB table write in the first cycle after it, so the write waits for the clear."""

    def issue():
        env.model.reg_write(addr, value)
        env.apb.write_nowait(addr, value)

    env.bank.on_release.append(issue)
    await env.reset(cycles=cycles)


@cocotb.test()
async def test_staged_table_write(dut):
    """A table write waiting for the reset-time clear takes upsets in its staged request and in its encoded word."""
    env = Env(dut, seed=3106, watchdog=80_000)
    await env.start()
    rng = env.rng
    registers = await tmr_registers(env)
    watch = ApbWatch(env)
    regs = dut.u_router.u_config_port.u_regs
    word = PlainFlop(scope_flop(regs, TABLE_WORD_BITS))
    ram = TableRam(dut)
    control = register_at(registers, "u_config_port.u_regs.u_table_ctrl") if registers else None
    env.log.info("staged request %s, waiting word %s", control, word.name)

    kinds = ["request", "word", "both"] * 3 if control else ["word"] * 6
    rng.shuffle(kinds)
    for trial, kind in enumerate(kinds):
        header = rng.randint(40, 254)
        index = header - 32
        ports = rng.sample(list(LINKS), rng.randint(1, 3))
        value = entry_value(ports, delete=rng.random() < 0.5, high=rng.random() < 0.5)
        count = len(watch.transfers)
        await table_write_at_release(env, table_address(header), value)

        # UPSETS WHILE IT WAITS
        await env.cycles(rng.randint(8, 150))
        await FallingEdge(dut.clk)
        transfer = watch.transfers[count]
        assert transfer.done is None and transfer.write, f"trial {trial}: the write is no longer waiting: {transfer}"
        flip_cycle = env.cycle
        flipped = []
        if kind in ("request", "both"):
            replica = rng.randrange(3)
            bit = rng.randrange(control.width)
            control.flip(replica, bit)
            env.model.note_disagree(replica)
            flipped.append(f"replica {replica} bit {bit} of the request")
        if kind in ("word", "both"):
            bit = rng.randrange(TABLE_WORD_BITS)
            if kind == "both":
                await FallingEdge(dut.clk)
            held = word.read()
            word.flip(bit)
            env.model.inject_table_error(index, 1)
            flipped.append(f"bit {bit} of the word {held:#09x}")
        await env.apb.wait()
        await env.until(lambda: transfer.done is not None, step=1, limit=400)
        stored = ram.word(index)

        env.log.info("trial %d: write of %#07x to entry %d done %d cycles after its setup, %s flipped in cycle %d "
                     "of the wait, RAM word %#09x", trial, value, index, transfer.done - transfer.setup,
                     " and ".join(flipped), flip_cycle - transfer.setup, stored)

        # The scrubber reads entry 0 when the clear ends and is stopped before it reaches any other.
        await env.write(SCRUB_PERIOD, 0)

        # EXACTLY THE RIGHT ENTRY
        await env.read(table_address(header))
        neighbours = [other for other in (index ^ 1 << shift for shift in range(8)) if other < TABLE_WORDS - 1]
        for other in neighbours:
            await env.read(table_address(other + 32))

        # ROUTED BY IT
        source = rng.choice([port for port in LINKS if port not in ports])
        env.send(source, [header, source, trial, *payload(rng, 0, 30), EOP])
        stats = await env.finish()
        assert stats["exact"] == env.board.stats["expected"] == 1, (trial, stats)
        await check_counters(env)
        await env.check_registers([ECC_CORRECTED, ECC_UNCORRECTABLE, ECC_LAST_INDEX, INVALID_FLAGS])
    await env.check_irq()
