from upsets import find_protected

from edac_model import BUILD, BUILD_TMR


async def protected_registers(env):
    """(TMR registers with replicas, parity registers with a parity flop) of the controller,
    checked against BUILD bit 24. A build without TMR must hold neither."""
    if not env.probes:
        raise AssertionError("the register replicas are internal probes, and this testbench runs without probes")
    found = find_protected(env.dut.u_edac)
    built = bool(await env.read(BUILD) & BUILD_TMR)
    if found.hidden:
        raise AssertionError(f"value_q of {found.hidden[0]} is not visible to the testbench")
    if built and not found.tmr:
        raise AssertionError(f"BUILD shows TMR, but no wwk_tmr_reg below {env.dut.u_edac._path} holds "
                             f"replicas ({len(found.plain_tmr)} without)")
    if not built and (found.tmr or found.parity):
        raise AssertionError(f"BUILD shows no TMR, but {len(found.tmr)} TMR and {len(found.parity)} parity "
                             "registers hold replicas or parity flops")
    env.log.info("%d TMR registers (%d bits) and %d parity registers below %s", len(found.tmr),
                 sum(register.width for register in found.tmr), len(found.parity), env.dut.u_edac._path)
    return found.tmr, found.parity
