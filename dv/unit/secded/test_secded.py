import itertools
import os
import random

import cocotb
from cocotb.triggers import Timer
from cocotb.types import Logic

from hsiao_model import CHECK_BITS, CODE_BITS, CODE_MASK, DATA_BITS, DATA_MASK, load

SEED = int(os.environ.get("SECDED_SEED", "1"))
RANDOM_DATA = int(os.environ.get("SECDED_RANDOM_DATA", "8"))  # random words beside the fixed ones
RANDOM_CODES = int(os.environ.get("SECDED_RANDOM_CODES", "4000"))

MODEL = load()


def data_words():
    rng = random.Random(f"{SEED}:data")
    words = [0, DATA_MASK]
    words += [1 << bit for bit in range(DATA_BITS)]
    words += [rng.getrandbits(DATA_BITS) for _ in range(RANDOM_DATA)]
    return words


def read(signal, what):
    value = signal.value
    if not value.is_resolvable:
        raise AssertionError(f"{what} is not a known value ({value})")
    return int(value) if isinstance(value, Logic) else value.to_unsigned()


class Harness:
    def __init__(self, dut):
        self.dut = dut
        self.checked = 0

    async def encode(self, data):
        self.dut.data_i.value = data
        await Timer(1, "ns")
        return read(self.dut.encoded_o, "encoded_o")

    async def decode(self, code):
        self.dut.code_i.value = code
        await Timer(1, "ns")
        return (
            read(self.dut.corrected_o, "corrected_o"),
            read(self.dut.corrected_data_o, "corrected_data_o"),
            bool(read(self.dut.single_error_o, "single_error_o")),
            bool(read(self.dut.double_error_o, "double_error_o")),
        )

    async def check_decode(self, code, expected, what):
        """Compare the design with the model, and the model with the outcome the case implies."""
        model = MODEL.decode(code)
        assert model == expected, f"{what}: model gives {model}, the case implies {expected}"
        design = await self.decode(code)
        assert design == model, f"{what}: raw {code:010x} decodes to {fields(design)}, model {fields(model)}"
        self.checked += 1


def fields(result):
    code, data, single, double = result
    return f"code {code:010x} data {data:08x} single {int(single)} double {int(double)}"


# MATRIX
@cocotb.test()
async def test_matrix(dut):
    """The table is a Hsiao code whose raw all-zero and all-ones words are double errors."""
    data_columns = MODEL.columns[:DATA_BITS]
    assert all(bin(column).count("1") == 3 for column in data_columns), "a data column is not of weight 3"
    assert len(set(MODEL.columns)) == CODE_BITS, "two columns are equal"
    weights = MODEL.row_weights()
    assert max(weights) - min(weights) <= 1, f"row weights {weights} are not balanced"
    assert 0 <= MODEL.invert < (1 << CHECK_BITS)
    for code in (0, CODE_MASK):
        syndrome = MODEL.syndrome(code)
        assert syndrome != 0 and syndrome not in MODEL.columns, f"raw {code:010x} has syndrome {syndrome:07b}"
    dut._log.info("row weights %s, inverted check bits %s", weights, f"{MODEL.invert:07b}")


# ENCODE
@cocotb.test()
async def test_encode(dut):
    """Encoded words and the init word match the model and decode clean."""
    harness = Harness(dut)
    rng = random.Random(f"{SEED}:encode")
    words = data_words() + [rng.getrandbits(DATA_BITS) for _ in range(RANDOM_CODES)]
    for data in words:
        expected = MODEL.encode(data)
        encoded = await harness.encode(data)
        assert encoded == expected, f"data {data:08x} encodes to {encoded:010x}, model {expected:010x}"
        await harness.check_decode(encoded, (expected, data, False, False), f"clean word of {data:08x}")
    zero = read(dut.zero_o, "zero_o")
    assert zero == MODEL.encode(0), f"init word {zero:010x}, model {MODEL.encode(0):010x}"
    dut._log.info("%d words encoded and decoded", harness.checked)


# SINGLE AND DOUBLE ERRORS
@cocotb.test()
async def test_single_errors(dut):
    """Every single-bit error of every data word is corrected."""
    harness = Harness(dut)
    for data in data_words():
        code = MODEL.encode(data)
        for bit in range(CODE_BITS):
            await harness.check_decode(code ^ (1 << bit), (code, data, True, False), f"data {data:08x} bit {bit}")
    assert harness.checked == len(data_words()) * CODE_BITS
    dut._log.info("%d single errors", harness.checked)


@cocotb.test()
async def test_double_errors(dut):
    """Every double-bit error of every data word is reported and left as stored."""
    harness = Harness(dut)
    for data in data_words():
        code = MODEL.encode(data)
        for first, second in itertools.combinations(range(CODE_BITS), 2):
            raw = code ^ (1 << first) ^ (1 << second)
            await harness.check_decode(
                raw, (raw, raw & DATA_MASK, False, True), f"data {data:08x} bits {first} and {second}"
            )
    assert harness.checked == len(data_words()) * CODE_BITS * (CODE_BITS - 1) // 2
    dut._log.info("%d double errors", harness.checked)


# RAW WORDS
@cocotb.test()
async def test_raw_words(dut):
    """All-zero and all-ones raw words are double errors. Random raw words match the model."""
    harness = Harness(dut)
    await harness.check_decode(0, (0, 0, False, True), "all-zero word")
    await harness.check_decode(CODE_MASK, (CODE_MASK, DATA_MASK, False, True), "all-ones word")

    rng = random.Random(f"{SEED}:raw")
    for _ in range(RANDOM_CODES):
        code = rng.getrandbits(CODE_BITS)
        await harness.check_decode(code, MODEL.decode(code), "random raw word")
    dut._log.info("%d raw words", harness.checked)
