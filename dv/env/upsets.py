import logging

from cocotb.handle import HierarchyArrayObject, HierarchyObject
from cocotb.types import LogicArray

TMR_MODULE = "wwk_tmr_reg"
PARITY_MODULE = "wwk_parity_reg"
REPLICAS = ("replica_a", "replica_b", "replica_c")
NUM_INPUTS = 17
SLOT_WIDTH = 17
TABLE_WORD_BITS = 25  # table entry with its six check bits

# REGISTERS
BUILD = 0x01C
IRQ_STATUS = 0x020
DISAGREE = (0x028, 0x02C, 0x030)
PARITY_ERRORS = 0x04C

# A flip is counted at the clock edge that repairs it, or one edge later.
COUNT_DELAY = 2

VPI_HINT = ("the simulator build must give VPI access to the design's internals "
            "(for Verilator, public_flat_rw on the replicas of wwk_tmr_reg, on value_q and parity_q of "
            "wwk_parity_reg, on the flops of wwk_config_regs and on slot_mask_q of wwk_allocator)")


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


class ParityRegister:
    """A wwk_parity_reg instance: value bits 0 to width-1, and the parity bit at index width."""

    def __init__(self, path, value, parity):
        self.path = path
        self.value = value
        self.parity = parity
        self.width = len(value)

    @property
    def name(self):
        return self.path.split(".", 1)[-1]

    @property
    def bits(self):
        return self.width + 1

    def read(self):
        return as_int(self.value.value) | as_int(self.parity.value) << self.width

    def flip(self, bit):
        """Invert value bit `bit`, or the parity bit for bit == width. Call between a falling and the next rising edge."""
        if bit == self.width:
            self.parity.value = as_int(self.parity.value) ^ 1
        else:
            self.value.value = as_int(self.value.value) ^ (1 << bit)

    def __repr__(self):
        return f"{self.name} ({self.width} bits and parity)"


class Protected:
    """The protected registers of one build."""

    def __init__(self):
        self.tmr = []           # TmrRegister
        self.plain_tmr = []     # paths of wwk_tmr_reg instances without replicas
        self.parity = []        # ParityRegister
        self.plain_parity = []  # paths of wwk_parity_reg instances without a parity flop
        self.hidden = []        # paths whose flops the simulator does not show


_found = {}


def repeats_parent(scope, child):
    """Verilator lists a generate array once more inside itself, without end, so such a child is skipped."""
    return child._path.rsplit(".", 1)[-1] == scope._path.rsplit(".", 1)[-1]


def quiet_walk(root, visit):
    """Call visit(handle) on every module instance below `root`; visit returns True to descend."""

    def walk(scope):
        for child in scope:
            if repeats_parent(scope, child):
                continue
            if isinstance(child, HierarchyArrayObject):
                walk(child)
            elif isinstance(child, HierarchyObject) and visit(child):
                walk(child)

    # The walk meets handles of type parameters that the simulator interface cannot map,
    # and each one logs a warning, so the interface's logger is quietened meanwhile.
    gpi_log = logging.getLogger("gpi")
    level = gpi_log.level
    gpi_log.setLevel(logging.ERROR)
    try:
        walk(root)
    finally:
        gpi_log.setLevel(level)


def find_protected(root):
    """Every wwk_tmr_reg and wwk_parity_reg instance below `root`. The walk runs once per simulation."""
    if root._path in _found:
        return _found[root._path]
    found = Protected()

    def visit(child):
        if child._def_name == TMR_MODULE:
            try:
                block = child.gen_tmr
                found.tmr.append(TmrRegister(child._path, [getattr(block, name) for name in REPLICAS]))
            except AttributeError:
                found.plain_tmr.append(child._path)
            return False
        if child._def_name == PARITY_MODULE:
            try:
                value = child.value_q
            except AttributeError:
                found.hidden.append(child._path)
                return False
            try:
                parity = child.gen_parity.parity_q
            except AttributeError:
                found.plain_parity.append(child._path)
                return False
            found.parity.append(ParityRegister(child._path, value, parity))
            return False
        return True

    quiet_walk(root, visit)
    _found[root._path] = found
    return found


def find_tmr_registers(root):
    """The registers that hold replicas, and the paths of the wwk_tmr_reg instances that do not."""
    found = find_protected(root)
    return found.tmr, found.plain_tmr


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


async def parity_registers(env):
    """The parity-protected registers, checked against BUILD bit 0.

    The TMR build must hold wwk_parity_reg instances with their parity flop, and the build
    without TMR must hold none with one. Returns an empty list for the build without TMR.
    """
    found = find_protected(env.dut)
    build = await env.read(BUILD, check=False)
    built = bool(build & 1)
    if found.hidden:
        raise AssertionError(f"value_q of {found.hidden[0]} is not visible: {VPI_HINT}")
    if built and not found.parity:
        if found.plain_parity:
            raise AssertionError(f"BUILD reads {build:#x} (TMR built), but none of the {len(found.plain_parity)} "
                                 f"{PARITY_MODULE} instances holds gen_parity.parity_q, e.g. {found.plain_parity[0]}")
        raise AssertionError(f"BUILD reads {build:#x} (TMR built), but no {PARITY_MODULE} instance is visible "
                             f"below {env.dut._path}, so no parity-protected register can be upset")
    if not built and found.parity:
        raise AssertionError(f"BUILD reads {build:#x} (no TMR), but {len(found.parity)} {PARITY_MODULE} "
                             f"instances hold a parity flop, e.g. {found.parity[0].path}")
    if built:
        env.log.info("%d parity registers with %d protected bits found below %s", len(found.parity),
                     sum(register.bits for register in found.parity), env.dut._path)
    return found.parity


def register_at(registers, suffix):
    found = [register for register in registers if register.path.endswith(suffix)]
    if len(found) != 1:
        raise AssertionError(f"expected one TMR register ending in {suffix}, found {found}")
    return found[0]


def protected_at(root, suffix):
    """The one wwk_tmr_reg with replicas or wwk_parity_reg with parity whose path ends in `suffix`."""
    found = find_protected(root)
    matches = [register for register in (*found.tmr, *found.parity) if register.path.endswith(suffix)]
    if len(matches) != 1:
        raise AssertionError(f"expected one protected register ending in {suffix}, found {matches}")
    return matches[0]


async def check_counters(env):
    """Compare DISAGREE_0..2, PARITY_ERRORS and IRQ_STATUS with the model, after the counting delay.

    Returns the values of DISAGREE_0..2, IRQ_STATUS and PARITY_ERRORS in that order.
    """
    await env.cycles(COUNT_DELAY)
    return [await env.read(addr) for addr in (*DISAGREE, IRQ_STATUS, PARITY_ERRORS)]


def scope_flop(scope, width):
    """The one flop (a name ending in _q) of `width` bits directly in `scope`."""
    found = []
    for child in scope:
        name = child._name
        if isinstance(child, (HierarchyObject, HierarchyArrayObject)) or not name.endswith("_q"):
            continue
        try:
            if len(child) == width:
                found.append(child)
        except TypeError:
            continue
    if len(found) != 1:
        raise AssertionError(f"expected one {width}-bit flop in {scope._path}, found "
                             f"{[child._name for child in found]}: {VPI_HINT}")
    return found[0]


class PlainFlop:
    """A vector of plain flops, flipped one bit at a time."""

    def __init__(self, handle):
        self.handle = handle
        self.width = len(handle)

    @property
    def name(self):
        return self.handle._path.split(".", 1)[-1]

    def read(self):
        return as_int(self.handle.value)

    def flip(self, bit):
        self.handle.value = self.read() ^ (1 << bit)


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
