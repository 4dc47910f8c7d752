"""Reference model of the payload SECDED code, built from the check matrix alone.

The matrix is read from the committed constant table. Encode sums the columns of the set data
bits. Decode sums the columns of every set bit of the word, with the inverted check bits turned
back first, and looks the syndrome up in a table of columns.
"""

import re
from pathlib import Path

DATA_BITS = 32
CHECK_BITS = 7
CODE_BITS = DATA_BITS + CHECK_BITS
DATA_MASK = (1 << DATA_BITS) - 1
CODE_MASK = (1 << CODE_BITS) - 1
TABLE = Path(__file__).resolve().parents[3] / "rtl" / "wwk_hsiao_pkg.sv"


def read_table(path=TABLE):
    """Data columns (index = data bit) and the inverted check mask of the package file."""
    text = Path(path).read_text()
    columns = {}
    for value, bit in re.findall(r"7'b([01]{7}),?\s*// data (\d+)", text):
        columns[int(bit)] = int(value, 2)
    if sorted(columns) != list(range(DATA_BITS)):
        raise ValueError(f"{path}: expected a column for each of the {DATA_BITS} data bits")
    invert = re.findall(r"HsiaoInvert = 7'b([01]{7});", text)
    if len(invert) != 1:
        raise ValueError(f"{path}: expected one HsiaoInvert")
    return [columns[bit] for bit in range(DATA_BITS)], int(invert[0], 2)


class Hsiao:
    def __init__(self, data_columns, invert):
        self.columns = list(data_columns) + [1 << row for row in range(CHECK_BITS)]
        self.invert = invert
        self.position = {column: bit for bit, column in enumerate(self.columns)}

    def syndrome_of(self, word):
        syndrome = 0
        for bit in range(CODE_BITS):
            if (word >> bit) & 1:
                syndrome ^= self.columns[bit]
        return syndrome

    def encode(self, data):
        check = self.syndrome_of(data & DATA_MASK)
        return ((check ^ self.invert) << DATA_BITS) | (data & DATA_MASK)

    def syndrome(self, code):
        return self.syndrome_of(code ^ (self.invert << DATA_BITS))

    def decode(self, code):
        """(corrected code, corrected data, single error, double error)"""
        syndrome = self.syndrome(code)
        if syndrome == 0:
            return code, code & DATA_MASK, False, False
        if syndrome in self.position:
            corrected = code ^ (1 << self.position[syndrome])
            return corrected, corrected & DATA_MASK, True, False
        return code, code & DATA_MASK, False, True

    def row_weights(self):
        return [sum((column >> row) & 1 for column in self.columns[:DATA_BITS]) for row in range(CHECK_BITS)]


def load():
    return Hsiao(*read_table())
