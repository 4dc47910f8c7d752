import logging

from cocotb.handle import HierarchyArrayObject, HierarchyObject

from upsets import repeats_parent

RAM_MODULE = "wwk_sram_sp"
TABLE_WORDS = 224
STORED_BITS = 25  # SECDED table word in bits 24:0 of each RAM word
STORED_MASK = (1 << STORED_BITS) - 1

VPI_HINT = ("the simulator build must give VPI access to the RAM array "
            "(for Verilator, public_flat_rw on memory of wwk_sram_sp)")

_found = {}


def find_rams(root):
    """Every wwk_sram_sp instance below `root`, found once per simulation."""
    if root._path in _found:
        return _found[root._path]
    rams = []

    def walk(scope):
        for child in scope:
            if repeats_parent(scope, child):
                continue
            if isinstance(child, HierarchyArrayObject):
                walk(child)
            elif isinstance(child, HierarchyObject):
                if child._def_name == RAM_MODULE:
                    rams.append(child)
                else:
                    walk(child)

    # type parameters on the way log a warning each, as in the TMR register walk
    gpi_log = logging.getLogger("gpi")
    level = gpi_log.level
    gpi_log.setLevel(logging.ERROR)
    try:
        walk(root)
    finally:
        gpi_log.setLevel(level)
    _found[root._path] = rams
    return rams


class TableRam:
    """The routing table's RAM array, for injecting bit errors into stored words."""

    def __init__(self, dut):
        rams = find_rams(dut)
        if len(rams) != 1:
            raise AssertionError(f"expected one {RAM_MODULE} instance, found {[ram._path for ram in rams]}")
        try:
            self.memory = rams[0].memory
        except AttributeError:
            raise AssertionError(f"{rams[0]._path} shows no memory array: {VPI_HINT}") from None
        if len(self.memory) != TABLE_WORDS:
            raise AssertionError(f"{self.memory._path} has {len(self.memory)} words, expected {TABLE_WORDS}")
        self.width = len(self.memory[0])
        if self.width < STORED_BITS:
            raise AssertionError(f"{self.memory._path} words are {self.width} bits, expected at least {STORED_BITS}")

    def word(self, index):
        text = str(self.memory[index].value)
        try:
            return int(text, 2) & STORED_MASK
        except ValueError:
            raise AssertionError(f"table word {index} is unknown ({text})") from None

    def flip(self, index, bits):
        """Invert `bits` (positions 0 to 24) of word `index`. Call after a falling edge,
        with no write to that word in flight."""
        if not bits or any(not 0 <= bit < STORED_BITS for bit in bits) or len(set(bits)) != len(bits):
            raise ValueError(f"bad bit positions {bits}")
        full = int(str(self.memory[index].value), 2)
        mask = sum(1 << bit for bit in bits)
        self.memory[index].value = full ^ mask
        return (full ^ mask) & STORED_MASK
