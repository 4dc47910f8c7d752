import cocotb
from cocotb.triggers import FallingEdge, Timer

from env import Env
from links import LINK_MASK
from model.wwk_model import ID, IRQ_ENABLE, PORT_ENABLE, SCRUB_PERIOD, TIMEOUT_LIMIT, TIMEOUT_PRESCALE

CONTROL_OUTPUTS = ("rx_ready", "tx_valid", "tc_valid_out", "apb_pready", "apb_pslverr", "irq")
IDLE_INPUTS = {"rx_valid": 0, "rx_char": 0, "tx_ready": 0, "link_up": LINK_MASK, "link_err": 0,
               "tc_valid_in": 0, "tc_code_in": 0, "apb_psel": 0, "apb_penable": 0, "apb_pwrite": 0,
               "apb_pprot": 0, "apb_paddr": 0, "apb_pwdata": 0, "apb_pstrb": 0}
CYCLES_AFTER_RESET = 300
REGISTERS = (ID, PORT_ENABLE, TIMEOUT_PRESCALE, TIMEOUT_LIMIT, SCRUB_PERIOD, IRQ_ENABLE)


def unknown_outputs(dut):
    values = {name: str(getattr(dut, name).value) for name in CONTROL_OUTPUTS}
    return {name: text for name, text in values.items() if set(text.lower()) - {"0", "1"}}


@cocotb.test()
async def test_reset_from_x(dut):
    """From unknown flops, the netlist leaves reset with every control output known."""
    dut.clk.value = 0
    dut.rst_n.value = 1
    for name, value in IDLE_INPUTS.items():
        getattr(dut, name).value = value
    await Timer(1, unit="ns")

    # With every input known, an unknown output can only come from the flops.
    before = unknown_outputs(dut)
    dut._log.info("before reset, unknown control outputs: %s", before)
    assert before, "every control output is known before reset, so the run did not start from x"

    env = Env(dut, seed=701, watchdog=5_000)
    await env.start()
    released = env.cycle
    for _ in range(CYCLES_AFTER_RESET):
        await FallingEdge(dut.clk)
        unknown = unknown_outputs(dut)
        assert not unknown, f"cycle {env.cycle - released} after reset: {unknown}"

    # the register file leaves reset with the model's values
    await env.check_registers(REGISTERS)
    unknown = unknown_outputs(dut)
    assert not unknown, f"after the register reads: {unknown}"
