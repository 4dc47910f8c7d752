import cocotb
from cocotb.triggers import FallingEdge, Timer

from dn_env import DnEnv
from dn_model import (
    AGE_PERIOD, BUILD, COUNTERS, CTRL, ID, IRQ_ENABLE, IRQ_STATUS, NODE_ADDR, STATUS, TIMEOUT_LIMIT,
    TIMEOUT_PRESCALE,
)

CONTROL_OUTPUTS = ("host_tx_ready", "host_rx_valid", "net_tx_valid", "net_rx_ready", "apb_pready", "apb_pslverr",
                   "irq")
LOW_IN_RESET = ("host_tx_ready", "host_rx_valid", "net_tx_valid", "net_rx_ready", "apb_pready", "irq")
IDLE_INPUTS = {"host_tx_char": 0, "host_tx_valid": 0, "host_rx_ready": 0, "net_tx_ready": 0, "net_rx_char": 0,
               "net_rx_valid": 0, "net_link_up": 3, "net_link_err": 0, "apb_psel": 0, "apb_penable": 0,
               "apb_pwrite": 0, "apb_pprot": 0, "apb_paddr": 0, "apb_pwdata": 0, "apb_pstrb": 0,
               "bulk_start": 0, "bulk_count": 0, "bulk_seq_first": 0}
# harness nets that drive the interface's inputs
INTERFACE_INPUTS = ("dut_host_char", "dut_host_valid", "dut_host_ready", "dut_tx_ready", "dut_rx_char",
                    "dut_rx_valid", "net_link_up", "net_link_err", "apb_psel", "apb_penable", "apb_pwrite",
                    "apb_paddr", "apb_pwdata", "apb_pstrb")
CYCLES_AFTER_RESET = 400
REGISTERS = (ID, CTRL, NODE_ADDR, TIMEOUT_PRESCALE, TIMEOUT_LIMIT, AGE_PERIOD, STATUS, BUILD, IRQ_STATUS, IRQ_ENABLE,
             *COUNTERS)


def unknown(dut, names):
    values = {name: str(getattr(dut, name).value) for name in names}
    return {name: text for name, text in values.items() if set(text.lower()) - {"0", "1"}}


async def watch_reset(dut, seen):
    """Check the outputs that must be low in every reset cycle, at the falling edge."""
    while True:
        await FallingEdge(dut.clk)
        if str(dut.rst_n.value) != "0":
            continue
        values = {name: str(getattr(dut, name).value) for name in LOW_IN_RESET}
        high = {name: text for name, text in values.items() if text.strip("0")}
        assert not high, f"reset cycle {len(seen) + 1}: {high}"
        seen.append(values)


@cocotb.test()
async def test_reset_from_x(dut):
    """From unknown flops, the netlist leaves reset with every control output known."""
    dut.clk.value = 0
    dut.rst_n.value = 1
    for name, value in IDLE_INPUTS.items():
        getattr(dut, name).value = value

    # The harness's bulk source is unknown before reset and would pass x to the interface's
    # inputs, so its two state flops are set to idle by hand.
    dut.bulk_left.value = 0
    dut.bulk_tail.value = 0
    await Timer(1, unit="ns")
    inputs = unknown(dut, INTERFACE_INPUTS)
    assert not inputs, f"interface inputs unknown before reset: {inputs}"

    # With every input known, an unknown output can only come from the flops.
    before = unknown(dut, CONTROL_OUTPUTS)
    dut._log.info("before reset, unknown control outputs: %s", before)
    assert before, "every control output is known before reset, so the run did not start from x"

    env = DnEnv(dut, seed=801, watchdog=5_000)
    seen = []
    watcher = cocotb.start_soon(watch_reset(dut, seen))
    await env.start()
    assert len(seen) >= 3, f"outputs checked in {len(seen)} reset cycles"
    watcher.cancel()
    dut._log.info("outputs low in %d reset cycles", len(seen))

    released = env.cycle
    for _ in range(CYCLES_AFTER_RESET):
        await FallingEdge(dut.clk)
        found = unknown(dut, CONTROL_OUTPUTS)
        assert not found, f"cycle {env.cycle - released} after reset: {found}"

    # registers at the model's reset values
    await env.check_registers(REGISTERS)
    found = unknown(dut, CONTROL_OUTPUTS)
    assert not found, f"after the register reads: {found}"
