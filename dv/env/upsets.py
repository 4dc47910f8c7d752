import logging

from cocotb.handle import HierarchyArrayObject, HierarchyObject
from cocotb.types import LogicArray

TMR_MODULE = "wwk_tmr_reg"
REPLICAS = ("replica_a", "replica_b", "replica_c")
NUM_INPUTS = 17
SLOT_WIDTH = 17

# REGISTERS
BUILD = 0x01C
IRQ_STATUS = 0x020
DISAGREE = (0x028, 0x02C, 0x030)

# A flip is counted at the clock edge that repairs it, or one edge later.
COUNT_DELAY = 2

VPI_HINT = ("the simulator build must give VPI access to the design's internals "
            "(for Verilator, public_flat_rw on the replicas of wwk_tmr_reg and on slot_mask_q of wwk_allocator)")


def as_int(value):
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


class TmrRegister:
    def __init__(self, path, replicas):
        self.path = path
        self.replicas = replicas
        self.width = len(replicas[0])

    @property
    def name(self):
        return self.path.split(".", 1)[-1]

    def read(self, replica):
        return as_int(self.replicas[replica].value)

    def bit(self, replica, bit):
        return self.read(replica) >> bit & 1

    def flip(self, replica, bit):
        """Invert one bit of one replica. Call between a falling and the next rising edge."""
        self.replicas[replica].value = self.read(replica) ^ (1 << bit)

    def __repr__(self):
        return f"{self.name} ({self.width} bits)"


_found = {}


def find_tmr_registers(root):
    """Every wwk_tmr_reg instance below `root`, as the registers that hold replicas and
    the paths of those that do not. The walk runs once per simulation."""
    if root._path in _found:
        return _found[root._path]
    registers = []
    plain = []

    def walk(scope):
        for child in scope:
            if isinstance(child, HierarchyArrayObject):
                walk(child)
                continue
            if not isinstance(child, HierarchyObject):
                continue
            if child._def_name != TMR_MODULE:
                walk(child)
                continue
            try:
                block = child.gen_tmr
                replicas = [getattr(block, name) for name in REPLICAS]
            except AttributeError:
                plain.append(child._path)
                continue
            registers.append(TmrRegister(child._path, replicas))

    # The walk meets handles of type parameters that the simulator interface cannot map,
    # and each one logs a warning, so the interface's logger is quietened meanwhile.
    gpi_log = logging.getLogger("gpi")
    level = gpi_log.level
    gpi_log.setLevel(logging.ERROR)
    try:
        walk(root)
    finally:
        gpi_log.setLevel(level)
    _found[root._path] = (registers, plain)
    return registers, plain


async def tmr_registers(env):
    """The replicated registers, checked against BUILD bit 0.

    Returns an empty list for a build without TMR, where the model then expects every
    DISAGREE counter to stay 0.
    """
    registers, plain = find_tmr_registers(env.dut)
    build = await env.read(BUILD, check=False)
    built = bool(build & 1)
    env.model.tmr = built

    if built and not registers:
        if plain:
            raise AssertionError(f"BUILD reads {build:#x} (TMR built), but none of the {len(plain)} "
                                 f"{TMR_MODULE} instances holds replicas, e.g. {plain[0]}")
        raise AssertionError(f"BUILD reads {build:#x} (TMR built), but no {TMR_MODULE} instance is "
                             f"visible below {env.dut._path}: {VPI_HINT}")
    if not built and registers:
        raise AssertionError(f"BUILD reads {build:#x} (no TMR), but {len(registers)} {TMR_MODULE} "
                             f"instances hold replicas, e.g. {registers[0].path}")

    if built:
        bits = sum(register.width for register in registers)
        env.log.info("%d TMR registers with %d protected bits found below %s",
                     len(registers), bits, env.dut._path)
    else:
        env.log.info("BUILD reads %#x: build without TMR, %d %s instances hold no replica, so no upset "
                     "is injected and the test checks that DISAGREE_0..2 stay 0", build, len(plain), TMR_MODULE)
    return registers


def register_at(registers, suffix):
    found = [register for register in registers if register.path.endswith(suffix)]
    if len(found) != 1:
        raise AssertionError(f"expected one TMR register ending in {suffix}, found {found}")
    return found[0]


async def check_counters(env):
    """Compare DISAGREE_0..2 and IRQ_STATUS with the model, after the counting delay."""
    await env.cycles(COUNT_DELAY)
    return [await env.read(addr) for addr in (*DISAGREE, IRQ_STATUS)]


class SlotMasks:
    """Request masks of the allocator's slots, one 17-bit field per input."""

    def __init__(self, dut):
        try:
            self.handle = dut.u_router.u_allocator.slot_mask_q
        except AttributeError:
            raise AssertionError(f"slot_mask_q of the allocator is not visible: {VPI_HINT}") from None
        width = len(self.handle)
        if width != SLOT_WIDTH * NUM_INPUTS:
            raise AssertionError(f"slot_mask_q has {width} bits, expected {SLOT_WIDTH * NUM_INPUTS}")

    # Masks of slots that were never used are unknown, so the vector is handled as text
    # and only the field in use is converted.

    def read(self, port):
        text = str(self.handle.value)
        low = len(text) - SLOT_WIDTH * (port + 1)
        field = text[low:low + SLOT_WIDTH]
        try:
            return int(field, 2)
        except ValueError:
            return None

    def flip(self, port, bit):
        """Invert one mask bit of input `port`. Call between a falling and the next rising edge."""
        text = list(str(self.handle.value))
        position = len(text) - 1 - (SLOT_WIDTH * port + bit)
        if text[position] not in "01":
            raise AssertionError(f"mask bit {bit} of input {port} is unknown ({text[position]})")
        text[position] = "1" if text[position] == "0" else "0"
        self.handle.value = LogicArray("".join(text))


def port_bits(ports):
    return sum(1 << port for port in ports)
