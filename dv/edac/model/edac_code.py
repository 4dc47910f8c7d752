DATA_BITS = 32
CHECK_BITS = 7
CODE_BITS = DATA_BITS + CHECK_BITS
DATA_MASK = (1 << DATA_BITS) - 1
CHECK_MASK = (1 << CHECK_BITS) - 1
CODE_MASK = (1 << CODE_BITS) - 1

CLEAN, SINGLE, DOUBLE, UNKNOWN = "clean", "single", "double", "unknown"


def weight(value):
    return bin(value).count("1")


def error_class(flips):
    """Error state of a stored word by the bits flipped since its codeword was written."""
    return {0: CLEAN, 1: SINGLE, 2: DOUBLE}.get(weight(flips & CODE_MASK), UNKNOWN)


class Hsiao:
    """A (39,32) Hsiao SECDED code on stored words {check bits as stored, data}.

    `columns` holds the 32 check-matrix columns of the data bits, as 7-bit values, and the
    check bits take the unit columns. `inverted` is the mask of check bits stored inverted.
    """

    def __init__(self, columns, inverted=0):
        if len(columns) != DATA_BITS:
            raise ValueError(f"{len(columns)} data columns, expected {DATA_BITS}")
        if any(weight(column) % 2 == 0 for column in columns):
            raise ValueError("every Hsiao column has odd weight")
        units = [1 << bit for bit in range(CHECK_BITS)]
        if len(set(columns)) != DATA_BITS or set(columns) & set(units):
            raise ValueError("the columns must differ from each other and from the check columns")
        self.columns = list(columns)
        self.inverted = inverted & CHECK_MASK
        self.all_columns = self.columns + units  # by stored bit position
        self.position = {column: bit for bit, column in enumerate(self.all_columns)}

    def check(self, data):
        value = 0
        for bit, column in enumerate(self.columns):
            if data >> bit & 1:
                value ^= column
        return value

    def encode(self, data):
        data &= DATA_MASK
        return (self.check(data) ^ self.inverted) << DATA_BITS | data

    def syndrome(self, word):
        data = word & DATA_MASK
        stored = (word >> DATA_BITS & CHECK_MASK) ^ self.inverted
        return self.check(data) ^ stored

    def decode(self, word):
        """(data, state, flipped bit) of a stored word. A double or uncorrectable word keeps its
        data bits as stored and gives DOUBLE."""
        syndrome = self.syndrome(word)
        data = word & DATA_MASK
        if syndrome == 0:
            return data, CLEAN, None
        bit = self.position.get(syndrome)
        if bit is None:
            return data, DOUBLE, None
        if bit < DATA_BITS:
            data ^= 1 << bit
        return data, SINGLE, bit


# Check matrix of the design, typed in from the design notes, SECDED code: the column of data
# bit i, check bit 6 first. The check bits take the unit columns.
DESIGN_COLUMNS = [int(column, 2) for column in (
    "0001101", "0001110", "0010011", "0010101", "0010110", "0011001", "0011010", "0011100",
    "0100011", "0100101", "0100110", "0101001", "0101010", "0101100", "0110001", "0110010",
    "0110100", "0111000", "1000011", "1000101", "1000110", "1001001", "1001010", "1001100",
    "1010001", "1010010", "1010100", "1011000", "1100001", "1100010", "1100100", "1101000",
)]
DESIGN_INVERTED = 0b0000011  # check bits 0 and 1, design notes, SECDED code


def design_code():
    return Hsiao(DESIGN_COLUMNS, DESIGN_INVERTED)


def example_code():
    """A valid Hsiao code for the self-tests: the first 32 weight-3 columns, and an inverted
    subset that makes the all-zero and all-one words uncorrectable."""
    columns = [value for value in range(1 << CHECK_BITS) if weight(value) == 3][:DATA_BITS]
    for inverted in range(1, 1 << CHECK_BITS):
        code = Hsiao(columns, inverted)
        if all(code.decode(word)[1] == DOUBLE for word in (0, CODE_MASK)):
            return code
    raise AssertionError("no inverted subset makes both stuck words uncorrectable")
