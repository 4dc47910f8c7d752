POLYNOMIAL = 0x07


def _table_entry(value):
    for _ in range(8):
        value = ((value << 1) ^ POLYNOMIAL) if value & 0x80 else (value << 1)
    return value & 0xFF


_TABLE = [_table_entry(value) for value in range(256)]


def crc8(data, crc=0):
    """CRC-8 with polynomial 0x07, MSB first, no reflection and no final XOR."""
    for byte in data:
        if not 0 <= byte <= 0xFF:
            raise ValueError(f"CRC input {byte:#x} is not a byte")
        crc = _TABLE[crc ^ byte]
    return crc
