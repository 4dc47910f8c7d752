import cocotb
from cocotb.triggers import FallingEdge, Timer

from edac_env import OUTPUTS_IN_RESET, EdacEnv
from edac_gl_memory import use_macros
from edac_model import REGISTERS

CONTROL_OUTPUTS = ("req_ready", "rsp_valid", "apb_pready", "apb_pslverr", "irq")
IDLE_INPUTS = ("req_write", "req_addr", "req_wdata", "req_strb", "req_valid", "rsp_ready", "apb_psel",
               "apb_penable", "apb_pwrite", "apb_pprot", "apb_paddr", "apb_pwdata", "apb_pstrb")
CYCLES_AFTER_SWEEP = 200


def unknown(dut, names):
    values = {name: str(getattr(dut, name).value) for name in names}
    return {name: text for name, text in values.items() if set(text.lower()) - {"0", "1"}}


async def watch_reset(dut, seen):
    """Check the outputs that must be low in every reset cycle, at the falling edge."""
    while True:
        await FallingEdge(dut.clk)
        if str(dut.rst_n.value) != "0":
            continue
        values = {name: str(getattr(dut, name).value) for name in OUTPUTS_IN_RESET}
        high = {name: text for name, text in values.items() if text.strip("0")}
        assert not high, f"reset cycle {len(seen) + 1}: {high}"
        seen.append(values)


async def watch_known(dut, checked):
    """Every control output known at every falling edge once reset is released."""
    while True:
        await FallingEdge(dut.clk)
        if str(dut.rst_n.value) != "1":
            continue
        found = unknown(dut, CONTROL_OUTPUTS)
        assert not found, f"cycle {checked[0] + 1} after reset: {found}"
        checked[0] += 1


@cocotb.test()
async def test_reset_from_x(dut):
    """From unknown flops and RAM words, the netlist leaves reset with every control output known,
    sweeps every word to zero and holds the reset value of every register."""
    dut.clk.value = 0
    dut.rst_n.value = 1
    for name in IDLE_INPUTS:
        getattr(dut, name).value = 0
    await Timer(1, unit="ns")

    # With every input known, an unknown output can only come from the flops.
    before = unknown(dut, CONTROL_OUTPUTS)
    dut._log.info("before reset, unknown control outputs: %s", before)
    assert before, "every control output is known before reset, so the run did not start from x"

    env = EdacEnv(dut, seed=1801, watchdog=20_000, probes=False)
    memory = use_macros(env)
    assert memory.read(0) is None, "RAM word 0 is known before the init sweep"
    seen = []
    checked = [0]
    reset_watcher = cocotb.start_soon(watch_reset(dut, seen))
    known_watcher = cocotb.start_soon(watch_known(dut, checked))
    await env.start(wait_init=False)
    assert len(seen) >= 3, f"outputs checked in {len(seen)} reset cycles"
    reset_watcher.cancel()
    dut._log.info("outputs low in %d reset cycles", len(seen))

    # the init sweep, then idle cycles
    await env.wait_init()
    await env.cycles(CYCLES_AFTER_SWEEP)
    dut._log.info("control outputs known in %d cycles after reset", checked[0])
    assert checked[0] > env.config.bank_words, f"control outputs checked in only {checked[0]} cycles"

    await env.check_registers(sorted(REGISTERS))
    env.check_memory()
    known_watcher.cancel()
    found = unknown(dut, CONTROL_OUTPUTS)
    assert not found, f"after the register reads: {found}"
