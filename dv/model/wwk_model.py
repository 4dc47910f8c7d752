from dataclasses import dataclass

from .crc8 import crc8

# CHARACTERS
EOP = 0x100
EEP = 0x101
FLAG = 0x100

# SIZES
NUM_PORTS = 17
LINKS = range(1, NUM_PORTS)
TABLE_WORDS = 224
LOGICAL_FIRST = 32
LOGICAL_LAST = 254
COUNT_MAX = 0xFFFF

# REGISTER OFFSETS
ID = 0x000
PORT_ENABLE = 0x004
LINK_STATUS = 0x008
TIMEOUT_PRESCALE = 0x00C
TIMEOUT_LIMIT = 0x010
SCRUB_PERIOD = 0x014
TIMECODE = 0x018
BUILD = 0x01C
IRQ_STATUS = 0x020
IRQ_ENABLE = 0x024
DISAGREE_0 = 0x028
DISAGREE_1 = 0x02C
DISAGREE_2 = 0x030
ECC_CORRECTED = 0x034
ECC_UNCORRECTABLE = 0x038
ECC_LAST_INDEX = 0x03C
TIMEOUT_FLAGS = 0x040
INVALID_FLAGS = 0x044
CMD_DROPPED = 0x048
PARITY_ERRORS = 0x04C
TABLE_BASE = 0x400
TABLE_END = TABLE_BASE + 4 * TABLE_WORDS

ID_VALUE = 0x5757_4B01
PORT_MASK = (1 << NUM_PORTS) - 1

# INTERRUPT BITS
IRQ_DISAGREE = 0
IRQ_CORRECTED = 1
IRQ_UNCORRECTABLE = 2
IRQ_TIMEOUT = 3
IRQ_INVALID_ADDR = 4
IRQ_CMD_DROPPED = 5
IRQ_PARITY = 6
IRQ_MASK = 0x7F

# TABLE ENTRY FIELDS
ENTRY_MASK = PORT_MASK
ENTRY_DELETE = 1 << 17
ENTRY_HIGH_PRIO = 1 << 18
ENTRY_BITS = ENTRY_MASK | ENTRY_DELETE | ENTRY_HIGH_PRIO

# COMMANDS
OP_READ = 0x01
OP_WRITE = 0x02
STATUS_OK = 0x00
STATUS_CRC = 0x01
STATUS_LENGTH = 0x02
STATUS_OPCODE = 0x03
STATUS_ADDRESS = 0x04
STATUS_UNCORRECTABLE = 0x05
MAX_REPLY_PATH = 8

# Register kinds: RO is read-only, RW honours byte lanes, W1C clears written ones,
# WC clears the whole field on any write with a byte lane set.
RO, RW, W1C, WC = "ro", "rw", "w1c", "wc"

REGISTERS = {
    ID: ("ID", RO, ID_VALUE, 0xFFFF_FFFF),
    PORT_ENABLE: ("PORT_ENABLE", RW, PORT_MASK, PORT_MASK),
    LINK_STATUS: ("LINK_STATUS", RO, 0, PORT_MASK),
    TIMEOUT_PRESCALE: ("TIMEOUT_PRESCALE", RW, 4000, 0xFFFF),
    TIMEOUT_LIMIT: ("TIMEOUT_LIMIT", RW, 8, 0xF),
    SCRUB_PERIOD: ("SCRUB_PERIOD", RW, 1024, 0xFFFF),
    TIMECODE: ("TIMECODE", RO, 0, 0xFF),
    BUILD: ("BUILD", RO, 0, 0x3),
    IRQ_STATUS: ("IRQ_STATUS", W1C, 0, IRQ_MASK),
    IRQ_ENABLE: ("IRQ_ENABLE", RW, 0, IRQ_MASK),
    DISAGREE_0: ("DISAGREE_0", WC, 0, COUNT_MAX),
    DISAGREE_1: ("DISAGREE_1", WC, 0, COUNT_MAX),
    DISAGREE_2: ("DISAGREE_2", WC, 0, COUNT_MAX),
    ECC_CORRECTED: ("ECC_CORRECTED", WC, 0, COUNT_MAX),
    ECC_UNCORRECTABLE: ("ECC_UNCORRECTABLE", WC, 0, COUNT_MAX),
    ECC_LAST_INDEX: ("ECC_LAST_INDEX", RO, 0, 0xFF),
    TIMEOUT_FLAGS: ("TIMEOUT_FLAGS", W1C, 0, PORT_MASK),
    INVALID_FLAGS: ("INVALID_FLAGS", W1C, 0, PORT_MASK),
    CMD_DROPPED: ("CMD_DROPPED", WC, 0, COUNT_MAX),
    PARITY_ERRORS: ("PARITY_ERRORS", WC, 0, COUNT_MAX),
}
REGISTER_BY_NAME = {spec[0]: offset for offset, spec in REGISTERS.items()}
DISAGREE = (DISAGREE_0, DISAGREE_1, DISAGREE_2)


def is_end(char):
    return char >= FLAG


def normalize(char):
    """Map a 9-bit character onto 0..255, EOP or EEP (bits 7:1 of a marker are ignored)."""
    if not 0 <= char <= 0x1FF:
        raise ValueError(f"character {char:#x} is not 9 bits")
    if char < FLAG:
        return char
    return EEP if char & 1 else EOP


def char_name(char):
    return "EOP" if char == EOP else "EEP" if char == EEP else f"{char:02x}"


def format_chars(chars, limit=12):
    if len(chars) <= limit:
        return " ".join(map(char_name, chars))
    head = limit // 2
    tail = limit - head
    return " ".join([*map(char_name, chars[:head]), f"..{len(chars) - limit} more..",
                     *map(char_name, chars[-tail:])])


def header_class(char):
    """Class of the first character of a packet: empty, config, path, invalid or logical."""
    char = normalize(char)
    if is_end(char):
        return "empty"
    if char == 0:
        return "config"
    if char <= NUM_PORTS - 1:
        return "path"
    if LOGICAL_FIRST <= char <= LOGICAL_LAST:
        return "logical"
    return "invalid"


def build_command(reply_path, opcode, address, data=0, header=0, crc=None, end=EOP):
    """Characters of a command packet entering the router, header first."""
    body = [len(reply_path), *reply_path, opcode, (address >> 8) & 0xFF, address & 0xFF,
            *(data >> shift & 0xFF for shift in (24, 16, 8, 0))]
    body.append(crc8(body) if crc is None else crc)
    return [header, *body, end]


@dataclass
class Packet:
    src: int
    chars: list
    ports: frozenset
    high_prio: bool = False

    def __post_init__(self):
        self.chars = [normalize(char) for char in self.chars]
        self.ports = frozenset(self.ports)

    def __repr__(self):
        ports = ",".join(str(port) for port in sorted(self.ports))
        prio = " high" if self.high_prio else ""
        return f"Packet(src {self.src} -> {{{ports}}}{prio}: {format_chars(self.chars)})"


@dataclass
class Route:
    kind: str
    ports: frozenset = frozenset()
    delete: bool = True
    high_prio: bool = False
    index: int = None


class UnpredictableRoute(Exception):
    """The allocator may send the packet to the configuration port or to a link."""


@dataclass
class _TableWord:
    value: int = 0
    flipped: int = 0  # bits in error, 2 or more is uncorrectable


class RouterModel:
    def __init__(self, tmr=True, timecode=True, links_up=True):
        self.tmr = tmr
        self.timecode = timecode
        self.link_up = {port: bool(links_up) for port in LINKS}
        self.reset()

    def reset(self):
        self._regs = {offset: spec[2] for offset, spec in REGISTERS.items()}
        self._table = [_TableWord() for _ in range(TABLE_WORDS)]
        self._last_code = 0

    # LINKS AND ENABLES

    def set_link(self, port, up):
        self._check_link(port)
        self.link_up[port] = bool(up)

    def enabled(self, port):
        return port == 0 or bool(self._regs[PORT_ENABLE] >> port & 1)

    def enabled_ports(self):
        return frozenset(port for port in range(NUM_PORTS) if self.enabled(port))

    @property
    def irq(self):
        return bool(self._regs[IRQ_STATUS] & self._regs[IRQ_ENABLE])

    # REGISTER FILE

    def reg_read(self, addr):
        self._check_address(addr)
        addr &= ~3
        if self._is_table(addr):
            word = self._table_read((addr - TABLE_BASE) >> 2)
            return (0, True) if word is None else (word, False)
        if addr not in REGISTERS:
            return 0, True
        return self._read_register(addr), False

    def reg_write(self, addr, data, strb=0xF):
        self._check_address(addr)
        if not 0 <= data <= 0xFFFF_FFFF:
            raise ValueError(f"write data {data:#x} is not 32 bits")
        if not 0 <= strb <= 0xF:
            raise ValueError(f"strobe {strb:#x} is not 4 bits")
        addr &= ~3

        if self._is_table(addr):
            if strb != 0xF:
                return True
            self._table[(addr - TABLE_BASE) >> 2] = _TableWord(data & ENTRY_BITS)
            return False
        if addr not in REGISTERS:
            return True

        _, kind, _, mask = REGISTERS[addr]
        lanes = sum(0xFF << 8 * lane for lane in range(4) if strb >> lane & 1)
        old = self._regs[addr]
        if kind == RW:
            self._regs[addr] = ((old & ~lanes) | (data & lanes)) & mask
        elif kind == W1C:
            self._regs[addr] = old & ~(data & lanes) & mask
        elif kind == WC and strb:
            self._regs[addr] = 0
        return False

    def reg_by_name(self, name):
        return self.reg_read(REGISTER_BY_NAME[name])[0]

    def _read_register(self, addr):
        if addr == PORT_ENABLE:
            return self._regs[addr] | 1
        if addr == LINK_STATUS:
            return 1 | sum(1 << port for port in LINKS if self.link_up[port])
        if addr == TIMECODE:
            return self._last_code if self.timecode else 0
        if addr == BUILD:
            return int(self.tmr) | int(self.timecode) << 1
        return self._regs[addr]

    @staticmethod
    def _is_table(addr):
        return TABLE_BASE <= addr & ~3 < TABLE_END

    @staticmethod
    def _check_address(addr):
        if not 0 <= addr <= 0xFFF:
            raise ValueError(f"register address {addr:#x} is not 12 bits")

    @staticmethod
    def _check_link(port):
        if port not in LINKS:
            raise ValueError(f"port {port} is not a link port (1..{NUM_PORTS - 1})")

    # ROUTING TABLE

    def table_entry(self, header):
        return self._table[header - LOGICAL_FIRST].value

    def inject_table_error(self, index, bits=1):
        """Flip `bits` stored bits of table word `index`; the next configuration write repairs it."""
        if not 0 <= index < TABLE_WORDS:
            raise ValueError(f"table index {index} out of range")
        self._table[index].flipped = bits

    def note_scrub(self, index):
        """The scrubber read word `index`: it counts an error and writes back a single-bit one."""
        word = self._table[index]
        if word.flipped:
            self.note_ecc(index, uncorrectable=word.flipped >= 2)
        if word.flipped == 1:
            word.flipped = 0

    def _table_read(self, index):
        word = self._table[index]
        return None if word.flipped >= 2 else word.value

    def _lookup(self, index):
        word = self._table[index]
        if word.flipped:
            self.note_ecc(index, uncorrectable=word.flipped >= 2)
        return self._table_read(index)

    # FAULT MANAGER

    def note_timeout(self, port):
        if not 0 <= port < NUM_PORTS:
            raise ValueError(f"port {port} out of range")
        self._regs[TIMEOUT_FLAGS] |= 1 << port
        self._raise_irq(IRQ_TIMEOUT)

    def note_disagree(self, replica, cycles=1):
        if not self.tmr:
            raise ValueError("the build without TMR reports no disagreement")
        offset = DISAGREE[replica]
        self._regs[offset] = min(COUNT_MAX, self._regs[offset] + cycles)
        if cycles:
            self._raise_irq(IRQ_DISAGREE)

    def note_upset_cycle(self, flips):
        """Replica upsets that meet in one cycle, as (register, replica, bit) triples.

        The block joins the pair signals of every TMR register, a and b differ and b and c
        differ, and charges one replica: 0 for the first pair alone, 2 for the second alone and
        1 for both. Returns the replica charged, or None if the upsets leave no pair differing.
        """
        replicas = {}
        for register, replica, bit in flips:
            if replica not in (0, 1, 2):
                raise ValueError(f"replica {replica} out of range")
            replicas.setdefault((register, bit), set()).symmetric_difference_update({replica})
        first = any((0 in hit) != (1 in hit) for hit in replicas.values())
        second = any((1 in hit) != (2 in hit) for hit in replicas.values())
        if not (first or second):
            return None
        replica = 1 if first and second else (0 if first else 2)
        self.note_disagree(replica)
        return replica

    def upset_register(self, addr):
        """A parity-protected configuration register failed its check and took its reset value."""
        if addr != SCRUB_PERIOD:
            raise ValueError(f"{addr:#x} is not held with parity")
        self._regs[addr] = REGISTERS[addr][2]
        self.note_parity()

    def note_parity(self, cycles=1):
        """Cycles in which a parity-protected register failed its check, in any build."""
        if cycles < 0:
            raise ValueError(f"negative cycle count {cycles}")
        self._regs[PARITY_ERRORS] = min(COUNT_MAX, self._regs[PARITY_ERRORS] + cycles)
        if cycles:
            self._raise_irq(IRQ_PARITY)

    def note_ecc(self, index, uncorrectable=False):
        offset = ECC_UNCORRECTABLE if uncorrectable else ECC_CORRECTED
        self._regs[offset] = min(COUNT_MAX, self._regs[offset] + 1)
        self._regs[ECC_LAST_INDEX] = index
        self._raise_irq(IRQ_UNCORRECTABLE if uncorrectable else IRQ_CORRECTED)

    def note_cmd_dropped(self):
        self._regs[CMD_DROPPED] = min(COUNT_MAX, self._regs[CMD_DROPPED] + 1)
        self._raise_irq(IRQ_CMD_DROPPED)

    def set_counter(self, name, value):
        offset = REGISTER_BY_NAME[name]
        if REGISTERS[offset][1] != WC:
            raise ValueError(f"{name} is not a counter")
        self._regs[offset] = min(COUNT_MAX, value)

    def _flag_invalid(self, port):
        self._regs[INVALID_FLAGS] |= 1 << port
        self._raise_irq(IRQ_INVALID_ADDR)

    def _raise_irq(self, bit):
        self._regs[IRQ_STATUS] |= 1 << bit

    # PACKETS

    def decode(self, src, header):
        """Route of a header entering on input `src`, with no side effect on flags or counters."""
        kind = header_class(header)
        route = Route(kind)
        if kind == "config":
            route.ports = frozenset({0})
        elif kind == "path":
            route.ports = frozenset({header})
        elif kind == "logical":
            index = header - LOGICAL_FIRST
            entry = self._table[index].value
            route.index = index
            route.ports = frozenset(port for port in range(NUM_PORTS) if entry >> port & 1)
            route.delete = bool(entry & ENTRY_DELETE)
            route.high_prio = bool(entry & ENTRY_HIGH_PRIO)
        route.ports = route.ports & self.enabled_ports()
        if src == 0:
            route.ports = route.ports - {0}
        return route

    def rx_packet(self, port, chars, cut=False):
        self._check_link(port)
        chars = [normalize(char) for char in chars]
        for position, char in enumerate(chars[:-1]):
            if is_end(char):
                raise ValueError(f"end marker at position {position} inside one packet")
        if chars and not is_end(chars[-1]):
            if not cut:
                raise ValueError("packet has no end marker and was not cut")
            chars.append(EEP)

        if not chars or not self.enabled(port):
            return []
        return self._route(port, chars)

    def _route(self, src, chars):
        route = self.decode(src, chars[0])
        if route.kind == "empty":
            return []
        if route.kind == "logical" and self._lookup(route.index) is None:
            return []
        if not route.ports:
            self._flag_invalid(src)
            return []

        body = chars[1:] if route.delete else chars
        if 0 in route.ports:
            if len(route.ports) > 1:
                raise UnpredictableRoute(
                    f"header {chars[0]} from input {src} may go to ports {sorted(route.ports)}")
            return self._command(body)
        return [Packet(src, body, route.ports, route.high_prio)]

    # CONFIGURATION COMMANDS

    def _command(self, chars):
        body, end = chars[:-1], chars[-1]
        if end == EEP or not body or not 1 <= body[0] <= MAX_REPLY_PATH or len(body) < body[0] + 1:
            self.note_cmd_dropped()
            return []

        length = body[0]
        reply_path = body[1:length + 1]
        fields = (body[length + 1:length + 8] + [0] * 7)[:7]
        opcode = fields[0]
        address = fields[1] << 8 | fields[2]
        data = int.from_bytes(bytes(fields[3:7]), "big")

        if len(body) != length + 9:
            status = STATUS_LENGTH
        elif body[length + 8] != crc8(body[:length + 8]):
            status = STATUS_CRC
        elif opcode not in (OP_READ, OP_WRITE):
            status = STATUS_OPCODE
        elif address > 0xFFF or not self._mapped(address):
            status = STATUS_ADDRESS
        elif opcode == OP_READ:
            data, error = self.reg_read(address)
            status = STATUS_UNCORRECTABLE if error else STATUS_OK
            if error:
                data = int.from_bytes(bytes(fields[3:7]), "big")
        else:
            self.reg_write(address, data)
            status = STATUS_OK

        reply = [status, opcode, address >> 8, address & 0xFF, *data.to_bytes(4, "big")]
        reply.append(crc8(reply))
        return self._route(0, [*reply_path, *reply, EOP])

    def _mapped(self, address):
        return address & ~3 in REGISTERS or self._is_table(address)

    # TIME-CODES

    def timecode_in(self, codes, filtered=True):
        """Codes presented in one cycle. Returns the copies to send, by port.

        With `filtered` clear every port but the source is returned, and the caller
        filters them with timecode_fanout as the code is compared.
        """
        for port, code in codes.items():
            self._check_link(port)
            if not 0 <= code <= 0xFF:
                raise ValueError(f"time-code {code:#x} is not 8 bits")
        if not self.timecode or not codes:
            return {}

        expected = ((self._last_code & 0x3F) + 1) & 0x3F
        in_sequence = sorted(port for port, code in codes.items() if code & 0x3F == expected)
        if not in_sequence:
            self._last_code = codes[min(codes)]
            return {}

        source = in_sequence[0]
        code = codes[source]
        self._last_code = code
        copies = {port: code for port in LINKS if port != source}
        return self.timecode_fanout(copies) if filtered else copies

    def timecode_fanout(self, copies):
        """The copies whose ports are up and enabled now."""
        return {port: code for port, code in copies.items() if self.link_up[port] and self.enabled(port)}

    @property
    def last_timecode(self):
        return self._last_code if self.timecode else 0


__all__ = [
    "EOP", "EEP", "Packet", "Route", "RouterModel", "UnpredictableRoute", "build_command",
    "crc8", "format_chars", "header_class", "normalize",
]
