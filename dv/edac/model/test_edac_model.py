import itertools
import random

import pytest

from edac_code import (
    CHECK_BITS, CHECK_MASK, CODE_BITS, CODE_MASK, DATA_BITS, DATA_MASK, CLEAN, DESIGN_COLUMNS, DESIGN_INVERTED, DOUBLE,
    SINGLE, design_code, example_code, weight,
)
from edac_model import (
    BUILD, COUNT_MAX, COUNTERS, CORRECTED_HOST, CORRECTED_SCRUB, CTRL, CTRL_INIT_START, ERROR_LOG, ID, ID_VALUE,
    INJECT_ARM, INJECT_CHECK, INJECT_DATA, IRQ_CORRECTED, IRQ_ENABLE, IRQ_INIT_DONE, IRQ_STATUS, IRQ_UNCORRECTABLE,
    LOG_DOUBLE, LOG_PARTIAL, LOG_SCRUB, LOG_VALID, REGISTERS, RO, SCRUB_PERIOD, STATUS, UNCORRECTABLE, WB_CANCELLED,
    WB_SKIPPED, WB_WRITTEN, EdacConfig, EdacModel, Request, Response, Undetermined,
)

RELEASE = 10


def ready_model(config=EdacConfig(), **options):
    model = EdacModel(config, **options)
    model.release(RELEASE)
    model.advance(model.ready_edge())
    return model


def run(model, request, edge, rsp=None):
    """Take a request at `edge` and answer it with what the model expects, two edges later."""
    expect = model.take(request, edge)
    if rsp is None:
        rsp = Response(expect.rdata, 1 if expect.corrected is None else expect.corrected, expect.error)
    assert model.seen(expect, edge + 2, rsp) is None
    taken, problem = model.respond(rsp, edge + 3)
    assert problem is None
    return taken


# CODE

def test_code_corrects_every_single_and_detects_every_double():
    code = example_code()
    rng = random.Random(1)
    for _ in range(20):
        data = rng.getrandbits(DATA_BITS)
        word = code.encode(data)
        assert code.decode(word) == (data, CLEAN, None)
        for bit in range(CODE_BITS):
            assert code.decode(word ^ 1 << bit)[:2] == (data, SINGLE)
        for first, second in itertools.combinations(range(CODE_BITS), 2):
            assert code.decode(word ^ 1 << first ^ 1 << second)[1] == DOUBLE


def test_code_stuck_words_are_uncorrectable():
    code = example_code()
    assert code.decode(0)[1] == DOUBLE
    assert code.decode(CODE_MASK)[1] == DOUBLE


# DESIGN CODE

DESIGN_DATA = [0, DATA_MASK, *(1 << bit for bit in range(DATA_BITS)), 0x1234_5678, 0xA5A5_5A5A, 0x8000_0001]


def test_design_columns_are_the_balanced_weight_three_set():
    left_out = {0b0000111, 0b0001011, 0b1110000}
    expected = [value for value in range(1 << CHECK_BITS) if weight(value) == 3 and value not in left_out]
    assert DESIGN_COLUMNS == expected
    rows = [sum(column >> row & 1 for column in DESIGN_COLUMNS) for row in range(CHECK_BITS)]
    assert rows == [13, 13, 14, 14, 14, 14, 14]
    assert DESIGN_INVERTED == 0b11


def test_design_code_init_and_all_ones_words():
    code = design_code()
    assert code.encode(0) == 0x03_0000_0000
    assert code.encode(DATA_MASK) == 0x00_FFFF_FFFF


@pytest.mark.parametrize("data", DESIGN_DATA)
def test_design_code_every_single_and_double(data):
    code = design_code()
    word = code.encode(data)
    assert code.decode(word) == (data, CLEAN, None)
    for bit in range(CODE_BITS):
        assert code.decode(word ^ 1 << bit) == (data, SINGLE, bit)
    for first, second in itertools.combinations(range(CODE_BITS), 2):
        flipped = word ^ 1 << first ^ 1 << second
        assert code.decode(flipped) == (flipped & DATA_MASK, DOUBLE, None)


def test_design_code_raw_words():
    code = design_code()
    assert code.syndrome(0) == 0b0000011
    assert code.syndrome(CODE_MASK) == 0b1111111
    assert code.decode(0) == (0, DOUBLE, None)
    assert code.decode(CODE_MASK) == (DATA_MASK, DOUBLE, None)

    # one more flip keeps the all-ones word uncorrectable, not so the all-zero word
    ones = [code.decode(CODE_MASK ^ 1 << bit)[1] for bit in range(CODE_BITS)]
    zeros = [code.decode(1 << bit)[1] for bit in range(CODE_BITS)]
    assert ones.count(SINGLE) == 0
    assert zeros.count(SINGLE) == 28


def test_design_code_odd_syndromes_off_the_columns_are_uncorrectable():
    code = design_code()
    columns = set(DESIGN_COLUMNS) | {1 << bit for bit in range(CHECK_BITS)}
    for syndrome in range(1, 1 << CHECK_BITS):
        # a check-bit-only pattern gives exactly this syndrome on a clean word
        word = code.encode(0) ^ syndrome << DATA_BITS
        state = code.decode(word)[1]
        assert state == (SINGLE if syndrome in columns else DOUBLE), f"syndrome {syndrome:07b}"


# REGISTERS

def test_reset_values():
    model = ready_model()
    for addr, (name, access, reset, mask) in REGISTERS.items():
        value, error = model.reg_read(addr)
        assert not error
        if reset is not None and addr != IRQ_STATUS and value is not None:
            assert value == reset, name
    assert model.reg_read(CTRL)[0] == 0x3
    assert model.reg_read(ID)[0] == ID_VALUE
    assert model.reg_read(BUILD)[0] == 2 | 11 << 8 | 64 << 16 | 1 << 24
    assert model.reg_read(STATUS)[0] == 0
    assert model.reg_read(IRQ_STATUS)[0] == 1 << IRQ_INIT_DONE


def test_status_init_busy_until_the_sweep_ends():
    model = EdacModel(EdacConfig(bank_words=16))
    model.release(5)
    model.advance(5 + 14)
    assert model.reg_read(STATUS)[0] & 1
    model.advance(5 + 15)
    assert not model.reg_read(STATUS)[0] & 1
    assert model.ready_edge() == 5 + 16


def test_unmapped_and_read_only():
    model = ready_model()
    for addr in (0x030, 0x03C, 0x06C, 0x100, 0xFFC):
        assert model.reg_read(addr) == (0, True)
        assert model.reg_write(addr, 1) is True
    for addr, spec in REGISTERS.items():
        if spec[1] == RO:
            before = model.reg_read(addr)
            assert model.reg_write(addr, 0xFFFF_FFFF) is False
            assert model.reg_read(addr) == before
    assert model.reg_read(ID | 3)[0] == ID_VALUE


def test_lanes():
    model = ready_model()
    model.reg_write(INJECT_DATA, 0x1122_3344, strb=0b0101)
    assert model.reg_read(INJECT_DATA)[0] == 0x0022_0044
    model.reg_write(SCRUB_PERIOD, 0xABCD_0000, strb=0xF)
    assert model.reg_read(SCRUB_PERIOD)[0] == 0
    model.reg_write(SCRUB_PERIOD, 0x1234, strb=0b10)
    assert model.reg_read(SCRUB_PERIOD)[0] == 0x1200
    model.reg_write(CTRL, 0, strb=0)
    assert model.reg_read(CTRL)[0] == 0x3
    model.reg_write(IRQ_STATUS, 0x1F, strb=0b10)
    assert model.reg_read(IRQ_STATUS)[0] == 1 << IRQ_INIT_DONE
    model.reg_write(IRQ_STATUS, 0x1F, strb=0b1)
    assert model.reg_read(IRQ_STATUS)[0] == 0


def test_counters_saturate_and_clear_by_any_strobe():
    model = ready_model()
    model.count(UNCORRECTABLE, COUNT_MAX + 5)
    assert model.reg_read(UNCORRECTABLE)[0] == COUNT_MAX
    model.reg_write(UNCORRECTABLE, 0, strb=0)
    assert model.reg_read(UNCORRECTABLE)[0] == COUNT_MAX
    model.reg_write(UNCORRECTABLE, 0, strb=0b0100)
    assert model.reg_read(UNCORRECTABLE)[0] == 0
    assert set(COUNTERS) >= {WB_WRITTEN, WB_SKIPPED, WB_CANCELLED}


# HOST REQUESTS

def test_reads_and_writes():
    model = ready_model()
    assert run(model, Request(False, 7), 100).rdata == 0
    run(model, Request(True, 7, 0xDEAD_BEEF), 101)
    assert run(model, Request(False, 7), 102).rdata == 0xDEAD_BEEF
    run(model, Request(True, 7, 0x1122_3344, strb=0b0110), 103)
    assert run(model, Request(False, 7), 104).rdata == 0xDE22_33EF
    run(model, Request(True, 7, 0, strb=0), 105)
    assert run(model, Request(False, 7), 106).rdata == 0xDE22_33EF


def test_address_past_memory():
    model = ready_model(EdacConfig(banks=1, bank_words=16))
    expect = run(model, Request(True, 16, 5), 100)
    assert (expect.rdata, expect.corrected, expect.error) == (0, 0, 1)
    assert run(model, Request(False, 0xFFFF), 101).error == 1
    assert all(model.counters[addr] == 0 for addr in COUNTERS)
    assert not model.log


def test_responses_in_order_and_mismatch_reported():
    model = ready_model()
    model.take(Request(True, 1, 11), 100)
    model.take(Request(False, 1), 101)
    assert model.respond(Response(0, 0, 0), 103)[1] is None
    expect, problem = model.respond(Response(12, 0, 0), 104)
    assert problem and "expected" in problem


def test_single_error_read_writes_back():
    model = ready_model()
    run(model, Request(True, 4, 0x55), 100)
    model.flip(4, 1 << 3)
    expect = run(model, Request(False, 4), 110)
    assert (expect.rdata, expect.corrected) == (0x55, 1)
    assert model.counters[CORRECTED_HOST] == 1
    assert model.log == 4 | LOG_VALID
    assert model.irq_status >> IRQ_CORRECTED & 1
    assert model.wb_waiting() == [True, False]
    model.settle(112)
    assert model.counters[WB_WRITTEN] == 1
    assert run(model, Request(False, 4), 200).corrected == 0


def test_read_of_waiting_write_back_word_is_open_and_resolved():
    model = ready_model()
    model.flip(6, 1 << 35)
    run(model, Request(False, 6), 100)
    expect = model.take(Request(False, 6), 103)
    assert expect.corrected is None
    assert model.seen(expect, 105, Response(0, 0, 0)) is None
    assert model.counters[WB_WRITTEN] == 1
    assert model.counters[CORRECTED_HOST] == 1


def test_double_error_read_and_partial_write():
    model = ready_model()
    run(model, Request(True, 9, 0xF0F0_F0F0), 100)
    model.flip(9, 0b11)
    expect = run(model, Request(False, 9), 110)
    assert (expect.rdata, expect.error) == (0xF0F0_F0F3, 1)
    expect = run(model, Request(True, 9, 0, strb=1), 120)
    assert (expect.rdata, expect.corrected, expect.error) == (0, 0, 1)
    assert model.counters[UNCORRECTABLE] == 2
    assert model.log == 9 | LOG_DOUBLE | LOG_VALID
    model.reg_write(ERROR_LOG, LOG_VALID, strb=0b0111)
    assert model.log
    model.reg_write(ERROR_LOG, LOG_VALID, strb=0b1000)
    run(model, Request(True, 9, 0, strb=1), 130)
    assert model.log == 9 | LOG_DOUBLE | LOG_PARTIAL | LOG_VALID
    assert model.irq_status >> IRQ_UNCORRECTABLE & 1
    run(model, Request(True, 9, 0x1234_5678), 140)
    assert run(model, Request(False, 9), 141).rdata == 0x1234_5678


def test_partial_write_on_single_error():
    model = ready_model()
    run(model, Request(True, 3, 0xAABB_CCDD), 100)
    model.flip(3, 1 << 31)
    expect = run(model, Request(True, 3, 0x11, strb=1), 110)
    assert (expect.corrected, expect.error) == (1, 0)
    assert model.counters[CORRECTED_HOST] == 1
    assert not model.log
    assert not model.irq_status >> IRQ_CORRECTED & 1
    assert run(model, Request(False, 3), 111).rdata == 0xAABB_CC11
    assert model.wb_waiting() == [False, False]


def test_write_back_skipped_and_cancelled():
    model = ready_model()
    model.flip(0, 1)
    model.flip(2, 1)
    run(model, Request(False, 0), 100)
    run(model, Request(False, 2), 101)
    assert model.counters[WB_SKIPPED] == 1
    run(model, Request(True, 0, 1), 104)
    assert model.reg_read(WB_CANCELLED)[0] is None
    assert model.reg_check(WB_CANCELLED, 1) is None
    assert model.reg_read(WB_WRITTEN)[0] == 0


def test_wb_disabled_loads_nothing():
    model = ready_model()
    model.reg_write(CTRL, 0x1)
    model.flip(5, 1 << 20)
    run(model, Request(False, 5), 100)
    model.settle(200)
    assert model.counters[WB_WRITTEN] == 0
    assert run(model, Request(False, 5), 300).corrected == 1


def test_scrub_read():
    model = ready_model()
    model.flip(11, 1)
    model.scrub_read(11, 100)
    assert model.counters[CORRECTED_SCRUB] == 1
    assert not model.log
    model.settle(100)
    model.flip(12, 0b101)
    model.scrub_read(12, 200)
    assert model.log == 12 | LOG_DOUBLE | LOG_SCRUB | LOG_VALID


def test_injection_marks_the_first_write():
    model = ready_model()
    model.reg_write(INJECT_DATA, 1 << 5)
    model.reg_write(INJECT_CHECK, 1 << 2)
    model.reg_write(INJECT_ARM, 1)
    run(model, Request(False, 1), 100)
    assert model.reg_read(INJECT_ARM)[0] == 1
    expect = run(model, Request(True, 1, 0x40), 101)
    assert expect.marked
    assert model.reg_read(INJECT_ARM)[0] == 0
    assert run(model, Request(False, 1), 102).error == 1
    assert run(model, Request(False, 1), 103).rdata == 0x60


def test_init_start_clears_memory_and_cancels_write_backs():
    model = ready_model()
    run(model, Request(True, 2, 9), 100)
    model.flip(4, 1)
    run(model, Request(False, 4), 110)
    model.reg_write(CTRL, CTRL_INIT_START | 0x3, edge=113)
    assert model.reg_check(STATUS, 0x13) is None
    assert model.reg_read(CTRL)[0] == 0x3
    model.init_done(200)
    assert model.irq_status >> IRQ_INIT_DONE & 1
    assert run(model, Request(False, 2), 201).rdata == 0
    assert model.reg_check(WB_WRITTEN, 0) is None
    assert model.counters[WB_CANCELLED] == 1


def test_irq_follows_enable():
    model = ready_model()
    assert not model.irq
    model.reg_write(IRQ_ENABLE, 1 << IRQ_INIT_DONE)
    assert model.irq


def test_three_flips_need_the_code():
    counting = ready_model(code=None)
    counting.flip(1, 0b111)
    with pytest.raises(Undetermined):
        counting.take(Request(False, 1), 100)
    coded = ready_model(code=example_code())
    coded.flip(1, 0b111)
    coded.take(Request(False, 1), 100)
    assert coded.stored_word(1) == example_code().encode(0) ^ 0b111
    assert CHECK_MASK << DATA_BITS | DATA_MASK == CODE_MASK


def test_three_flips_with_the_design_code():
    model = ready_model()
    code = design_code()
    run(model, Request(True, 8, 0x0F0F_0F0F), 100)
    stored = code.encode(0x0F0F_0F0F)

    # d0, d1 and c3: columns 0001101 ^ 0001110 ^ 0001000 = 0001011, a column left out
    model.flip(8, 1 << 0 | 1 << 1 | 1 << 35)
    expect = run(model, Request(False, 8), 110)
    assert (expect.rdata, expect.error) == ((stored ^ 0b11) & DATA_MASK, 1)

    # d0, d1 and c0: syndrome 0000010, read as a single error of c1 and written back so
    model.flip(8, 1 << 35 | 1 << 32)
    expect = run(model, Request(False, 8), 120)
    assert (expect.rdata, expect.corrected, expect.error) == (0x0F0F_0F0C, 1, 0)
    model.settle(122)
    assert model.stored_word(8) == code.encode(0x0F0F_0F0C)
    assert run(model, Request(False, 8), 200).corrected == 0


def test_raw_words_in_the_model():
    model = ready_model()
    code = design_code()
    for addr, raw in ((3, 0), (5, CODE_MASK)):
        model.flip(addr, code.encode(0) ^ raw)
        assert model.stored_word(addr) == raw
        expect = run(model, Request(False, addr), 100 + addr * 10)
        assert (expect.rdata, expect.corrected, expect.error) == (raw & DATA_MASK, 0, 1)
    assert model.counters[UNCORRECTABLE] == 2
    assert model.wb_waiting() == [False, False]


def test_upset_counts():
    model = ready_model()
    model.disagree(1)
    model.parity_error(2)
    assert model.reg_read(0x064)[0] == 1
    assert model.reg_read(0x05C)[0] == 2
    assert model.irq_status & 0b11 == 0b11
    plain = ready_model(EdacConfig(tmr=False))
    plain.disagree(0)
    assert plain.reg_read(0x060)[0] == 0


def test_preload_saturates_and_clear_met():
    model = ready_model()
    model.preload(CORRECTED_HOST, COUNT_MAX - 1)
    for _ in range(2):
        model.count(CORRECTED_HOST)
    assert model.reg_read(CORRECTED_HOST)[0] == COUNT_MAX
    model.reg_write(CORRECTED_HOST, 0)
    model.clear_met(CORRECTED_HOST)
    assert model.reg_read(CORRECTED_HOST)[0] == 1


def test_register_upset_reloads_the_reset_value():
    model = ready_model()
    model.reg_write(SCRUB_PERIOD, 7)
    model.reg_write(CTRL, 0)
    model.register_upset(SCRUB_PERIOD)
    model.register_upset(CTRL)
    assert model.reg_read(SCRUB_PERIOD)[0] == 1024
    assert model.reg_read(CTRL)[0] == 0x3
    assert model.reg_read(0x05C)[0] == 2
    with pytest.raises(ValueError):
        model.register_upset(IRQ_ENABLE)


# WRITE-BACK RULES IN THE DECODE CYCLE
# The testbench reports the write of every write-back, which these tests do by hand.

def observed(model):
    for register in model.wb:
        if register is not None:
            register.observed = True
    return model


def corrected_word(model, addr, edge):
    """A single-bit error in `addr`, read and decoded at `edge` + 2, its write-back loaded."""
    model.flip(addr, 1 << 4)
    run(model, Request(False, addr), edge)
    return observed(model)


def test_repeat_dropped_when_its_write_back_is_cancelled_in_the_decode_cycle():
    model = ready_model()
    corrected_word(model, 0, 100)
    read = model.take(Request(False, 0), 110)
    write = model.take(Request(True, 0, 7), 111)
    model.issued(read, 111)
    assert model.seen(read, 112, Response(0, 1, 0), following=True) is None
    model.issued(write, 112)
    assert model.seen(write, 113, Response(0, 0, 0)) is None
    assert (model.counters[WB_WRITTEN], model.counters[WB_CANCELLED], model.counters[WB_SKIPPED]) == (0, 1, 0)
    assert model.counters[CORRECTED_HOST] == 2
    assert model.reg_read(WB_CANCELLED)[0] == 1


def test_repeat_dropped_when_its_write_back_is_written_in_the_decode_cycle():
    model = ready_model()
    model.flip(0, 1 << 4)
    first = model.take(Request(False, 0), 100)
    second = model.take(Request(False, 0), 101)
    assert model.seen(first, 102, Response(0, 1, 0), following=True) is None
    observed(model).writeback_written(0, 103)
    assert second.corrected is None
    assert model.seen(second, 103, Response(0, 1, 0)) is None
    assert second.corrected == 1
    assert model.wb_waiting() == [False, False]
    model.settle(103)
    assert model.reg_read(WB_WRITTEN)[0] == 1
    assert model.counters[CORRECTED_HOST] == 2


def test_read_after_the_write_back_is_written_is_clean():
    model = ready_model()
    corrected_word(model, 0, 100)
    read = model.take(Request(False, 0), 103)
    model.writeback_written(0, 103)
    assert model.seen(read, 105, Response(0, 1, 0)) is not None
    assert read.corrected == 0
    assert model.counters[CORRECTED_HOST] == 1


def test_correction_skipped_while_the_register_is_cancelled_later():
    model = ready_model()
    corrected_word(model, 0, 100)
    model.flip(2, 1 << 6)
    read = model.take(Request(False, 2), 110)
    write = model.take(Request(True, 0, 5), 111)
    assert model.seen(read, 112, Response(0, 1, 0), following=False) is None
    assert model.counters[WB_SKIPPED] == 1
    model.issued(write, 113)
    assert model.counters[WB_CANCELLED] == 1
    assert model.wb_waiting() == [False, False]


def test_correction_loaded_where_the_register_is_cancelled_in_the_decode_cycle():
    model = ready_model()
    corrected_word(model, 0, 100)
    model.flip(2, 1 << 6)
    read = model.take(Request(False, 2), 110)
    write = model.take(Request(True, 0, 5), 111)
    assert model.seen(read, 112, Response(0, 1, 0), following=True) is None
    model.issued(write, 112)
    assert (model.counters[WB_SKIPPED], model.counters[WB_CANCELLED]) == (0, 1)
    assert model.wb[0].addr == 2


def test_host_write_in_the_decode_cycle_cancels_the_correction():
    model = ready_model()
    model.flip(0, 1 << 4)
    read = model.take(Request(False, 0), 100)
    write = model.take(Request(True, 0, 3), 101)
    assert model.seen(read, 102, Response(0, 1, 0), following=True) is None
    assert model.counters[WB_CANCELLED] == 1
    assert model.wb_waiting() == [False, False]


def test_host_write_after_the_decode_cycle_resolves_the_loaded_write_back():
    model = ready_model()
    model.flip(0, 1 << 4)
    read = model.take(Request(False, 0), 100)
    model.take(Request(False, 2), 101)
    write = model.take(Request(True, 0, 3), 102)
    assert model.seen(read, 102, Response(0, 1, 0), following=True) is None
    observed(model).writeback_written(0, 104)
    model.issued(write, 105)
    assert (model.counters[WB_WRITTEN], model.counters[WB_CANCELLED]) == (1, 0)
    assert model.word(0).data == 3


def test_partial_write_cancels_and_loads_nothing():
    model = ready_model()
    corrected_word(model, 0, 100)
    partial = model.take(Request(True, 0, 0xAB, strb=1), 110)
    model.issued(partial, 111)
    assert model.seen(partial, 112, Response(0, 1, 0)) is None
    assert partial.corrected == 1
    assert model.counters[WB_CANCELLED] == 1
    assert model.wb_waiting() == [False, False]


def test_corrections_in_the_init_drain_follow_the_usual_rules():
    model = ready_model()
    corrected_word(model, 0, 100)
    model.flip(2, 1 << 6)
    model.flip(1, 1 << 6)
    other_word = model.take(Request(False, 2), 110)
    other_bank = model.take(Request(False, 1), 111)
    model.reg_write(CTRL, CTRL_INIT_START | 0x3, edge=111)
    assert model.seen(other_word, 112, Response(0, 1, 0)) is None
    assert model.seen(other_bank, 113, Response(0, 1, 0)) is None
    assert model.counters[WB_SKIPPED] == 1
    assert observed(model).wb_waiting() == [True, True]
    assert model.reg_check(WB_CANCELLED, 0) is None
    with pytest.raises(AssertionError):
        model.writeback_written(0, 114)
    model.advance(115)
    assert model.counters[WB_CANCELLED] == 2
    assert model.wb_waiting() == [False, False]
    model.init_done(115 + model.config.bank_words)
    for edge in (3000, 3001):
        assert model.respond(Response(0, 1, 0), edge)[1] is None
    assert run(model, Request(False, 2), 3002).rdata == 0
