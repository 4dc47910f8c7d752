from model import EEP, EOP, build_command, crc8

LINKS = range(1, 17)
TABLE_BASE = 0x400
LOGICAL_FIRST = 32
LOGICAL_LAST = 254
INVALID_HEADERS = [*range(17, 32), 255]


def payload(rng, low=0, high=300):
    return [rng.randrange(256) for _ in range(rng.randint(low, high))]


def path_packet(route, body, end=EOP):
    return [*route, *body, end]


def random_route(rng, first, longest=4):
    """A chain of path headers, the first one for this router and the rest for routers beyond."""
    return [first, *(rng.randint(1, 16) for _ in range(rng.randint(0, longest - 1)))]


def entry_value(ports, delete=False, high=False):
    return sum(1 << port for port in ports) | int(delete) << 17 | int(high) << 18


def table_address(header):
    return TABLE_BASE + 4 * (header - LOGICAL_FIRST)


def command(reply_path, opcode, address, data=0, **options):
    return build_command(reply_path, opcode, address, data, **options)


__all__ = [
    "EEP", "EOP", "INVALID_HEADERS", "LINKS", "LOGICAL_FIRST", "LOGICAL_LAST", "TABLE_BASE",
    "command", "crc8", "entry_value", "path_packet", "payload", "random_route", "table_address",
]
