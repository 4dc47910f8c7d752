import copy
import random

import pytest

from .crc8 import crc8
from .scoreboard import Scoreboard
from .wwk_model import (EEP, EOP, Packet, RouterModel, UnpredictableRoute, build_command,
                        header_class)

ALL_LINKS = frozenset(range(1, 17))


def bitwise_crc8(data):
    crc = 0
    for byte in data:
        for bit in range(7, -1, -1):
            feedback = (crc >> 7 & 1) ^ (byte >> bit & 1)
            crc = (crc << 1) & 0xFF
            if feedback:
                crc ^= 0x07
    return crc


def entry(ports, delete=False, high=False):
    mask = sum(1 << port for port in ports)
    return mask | delete << 17 | high << 18


def table_address(header):
    return 0x400 + 4 * (header - 32)


def reply_chars(path, status, opcode, address, data):
    body = [status, opcode, address >> 8, address & 0xFF, *data.to_bytes(4, "big")]
    return [*path, *body, bitwise_crc8(body), EOP]


@pytest.fixture
def model():
    return RouterModel()


# CRC-8

def test_crc8_hand_values():
    assert crc8([]) == 0
    assert crc8([0x00]) == 0x00
    assert crc8([0x01]) == 0x07
    assert crc8([0x80]) == 0x89
    assert crc8(b"123456789") == 0xF4


def test_crc8_against_bitwise():
    generator = random.Random(7)
    strings = [[], [0xFF], [0x00, 0x00], list(range(16)), [0x02, 0x00, 0x24]]
    strings += [[generator.randrange(256) for _ in range(generator.randrange(1, 20))] for _ in range(200)]
    for data in strings:
        assert crc8(data) == bitwise_crc8(data), data


def test_crc8_residue_is_zero():
    data = [0x03, 0x05, 0x01, 0x00, 0x00]
    assert crc8(data + [crc8(data)]) == 0


# HEADER CLASSES

def test_header_classes():
    assert header_class(0) == "config"
    assert all(header_class(value) == "path" for value in range(1, 17))
    assert all(header_class(value) == "invalid" for value in range(17, 32))
    assert all(header_class(value) == "logical" for value in range(32, 255))
    assert header_class(255) == "invalid"
    assert header_class(EOP) == header_class(EEP) == "empty"
    assert header_class(0x1FE) == "empty"


# PATH ADDRESSING

def test_path_header_deleted(model):
    out = model.rx_packet(2, [7, 0x10, 0x20, EOP])
    assert out == [Packet(2, [0x10, 0x20, EOP], {7}, False)]


def test_path_chain_deletes_one_header(model):
    out = model.rx_packet(1, [3, 9, 4, 0xAA, EOP])
    assert out[0].chars == [9, 4, 0xAA, EOP]
    assert out[0].ports == {3}


def test_header_then_eop(model):
    assert model.rx_packet(4, [4, EOP])[0].chars == [EOP]


def test_markers_normalized(model):
    assert model.rx_packet(4, [6, 1, 0x1FE])[0].chars == [1, EOP]
    assert model.rx_packet(4, [6, 1, 0x103])[0].chars == [1, EEP]


def test_empty_packet_discarded_without_flag(model):
    assert model.rx_packet(3, [EOP]) == []
    assert model.rx_packet(3, [EEP]) == []
    assert model.reg_read(0x044) == (0, False)
    assert model.reg_read(0x020) == (0, False)


@pytest.mark.parametrize("header", [17, 25, 31, 255])
def test_invalid_header_sets_flag(model, header):
    assert model.rx_packet(9, [header, 1, 2, EOP]) == []
    assert model.reg_read(0x044) == (1 << 9, False)
    assert model.reg_read(0x020) == (1 << 4, False)


def test_input_cut_appends_eep(model):
    assert model.rx_packet(5, [8, 1, 2], cut=True)[0].chars == [1, 2, EEP]
    assert model.rx_packet(5, [8], cut=True)[0].chars == [EEP]
    assert model.rx_packet(5, [], cut=True) == []
    with pytest.raises(ValueError):
        model.rx_packet(5, [8, 1, 2])
    with pytest.raises(ValueError):
        model.rx_packet(5, [8, EOP, 2, EOP])


# LOGICAL ADDRESSING

def test_cleared_table_is_invalid(model):
    assert model.rx_packet(1, [40, 1, EOP]) == []
    assert model.reg_read(0x044)[0] == 1 << 1


def test_logical_entry_fields(model):
    assert not model.reg_write(table_address(40), entry({3, 4, 5, 6}, delete=True, high=True))
    out = model.rx_packet(2, [40, 9, EOP])
    assert out == [Packet(2, [9, EOP], {3, 4, 5, 6}, True)]

    model.reg_write(table_address(254), entry({12}))
    out = model.rx_packet(2, [254, 9, EOP])
    assert out == [Packet(2, [254, 9, EOP], {12}, False)]
    assert model.rx_packet(2, [254, EOP])[0].chars == [254, EOP]


def test_logical_mask_and_enables(model):
    model.reg_write(table_address(100), entry({3, 4}))
    model.reg_write(0x004, 0x1FFFF & ~(1 << 3))
    assert model.rx_packet(1, [100, EOP])[0].ports == {4}
    model.reg_write(0x004, 0x1FFFF & ~(1 << 3 | 1 << 4))
    assert model.rx_packet(1, [100, EOP]) == []
    assert model.reg_read(0x044)[0] == 1 << 1


def test_logical_to_config_port_is_command(model):
    model.reg_write(table_address(50), entry({0}, delete=True))
    command = build_command([6], 0x01, 0x000)
    out = model.rx_packet(2, [50, *command[1:]])
    assert out[0].chars == reply_chars([], 0, 0x01, 0x000, 0x5757_4B01)
    assert out[0].ports == {6}


def test_logical_to_config_or_link_is_unpredictable(model):
    model.reg_write(table_address(50), entry({0, 2}))
    with pytest.raises(UnpredictableRoute):
        model.rx_packet(2, [50, EOP])


# DISABLED PORTS

def test_disabled_input_discards_without_flag(model):
    model.reg_write(0x004, 0x1FFFF & ~(1 << 5))
    assert model.rx_packet(5, [2, 1, EOP]) == []
    assert model.reg_read(0x044)[0] == 0


def test_disabled_destination_sets_flag(model):
    model.reg_write(0x004, 0x1FFFF & ~(1 << 5))
    assert model.rx_packet(2, [5, 1, EOP]) == []
    assert model.reg_read(0x044)[0] == 1 << 2
    assert model.reg_read(0x004)[0] == 0x1FFFF & ~(1 << 5)


# REGISTERS

def test_reset_values():
    model = RouterModel()
    expected = {
        0x000: 0x5757_4B01, 0x004: 0x1FFFF, 0x008: 0x1FFFF, 0x00C: 4000, 0x010: 8,
        0x014: 1024, 0x018: 0, 0x01C: 3, 0x020: 0, 0x024: 0, 0x028: 0, 0x02C: 0, 0x030: 0,
        0x034: 0, 0x038: 0, 0x03C: 0, 0x040: 0, 0x044: 0, 0x048: 0, 0x04C: 0,
    }
    for address, value in expected.items():
        assert model.reg_read(address) == (value, False), hex(address)
    assert model.reg_read(0x400) == (0, False)
    assert model.reg_read(0x77C) == (0, False)


def test_build_register():
    assert RouterModel(tmr=False).reg_read(0x01C)[0] == 2
    assert RouterModel(timecode=False).reg_read(0x01C)[0] == 1


def test_unmapped(model):
    for address in (0x050, 0x100, 0x3FC, 0x780, 0xFFC, 0x782):
        assert model.reg_read(address) == (0, True), hex(address)
        assert model.reg_write(address, 0xFFFF_FFFF) is True


def test_low_address_bits_ignored(model):
    assert model.reg_read(0x001) == (0x5757_4B01, False)
    assert model.reg_write(0x406, 0x0000_0005) is False
    assert model.reg_read(0x404) == (0x0000_0005, False)


def test_read_only_ignored(model):
    for address in (0x000, 0x008, 0x018, 0x01C, 0x03C):
        before = model.reg_read(address)
        assert model.reg_write(address, 0x1234_5678) is False
        assert model.reg_read(address) == before


def test_port_enable_bit0_and_strobes(model):
    model.reg_write(0x004, 0)
    assert model.reg_read(0x004)[0] == 1
    model.reg_write(0x004, 0xFFFF_FFFF, strb=0x2)
    assert model.reg_read(0x004)[0] == 0xFF01
    model.reg_write(0x004, 0xFFFF_FFFF, strb=0x4)
    assert model.reg_read(0x004)[0] == 0x1FF01
    model.reg_write(0x00C, 0xABCD, strb=0x1)
    assert model.reg_read(0x00C)[0] == (4000 & 0xFF00) | 0xCD
    model.reg_write(0x010, 0xFF)
    assert model.reg_read(0x010)[0] == 0xF


def test_w1c_registers(model):
    model.rx_packet(3, [20, EOP])
    model.rx_packet(7, [20, EOP])
    model.note_timeout(4)
    assert model.reg_read(0x044)[0] == 1 << 3 | 1 << 7
    assert model.reg_read(0x020)[0] == 1 << 3 | 1 << 4
    model.reg_write(0x044, 1 << 3)
    assert model.reg_read(0x044)[0] == 1 << 7
    model.reg_write(0x044, 1 << 7, strb=0x2)
    assert model.reg_read(0x044)[0] == 1 << 7
    model.reg_write(0x044, 1 << 7, strb=0x1)
    assert model.reg_read(0x044)[0] == 0
    assert model.reg_read(0x020)[0] == 1 << 3 | 1 << 4
    model.reg_write(0x020, 1 << 4)
    assert model.reg_read(0x020)[0] == 1 << 3
    assert model.reg_read(0x040)[0] == 1 << 4


def test_counters_write_clear(model):
    model.note_disagree(1, cycles=3)
    model.note_disagree(2, cycles=0x20000)
    assert model.reg_read(0x02C)[0] == 3
    assert model.reg_read(0x030)[0] == 0xFFFF
    assert model.reg_read(0x020)[0] == 1
    model.reg_write(0x02C, 0, strb=0)
    assert model.reg_read(0x02C)[0] == 3
    model.reg_write(0x02C, 0, strb=0x8)
    assert model.reg_read(0x02C)[0] == 0
    with pytest.raises(ValueError):
        RouterModel(tmr=False).note_disagree(0)


@pytest.mark.parametrize("tmr", [True, False])
def test_parity_errors_counter(tmr):
    model = RouterModel(tmr=tmr)
    model.note_parity()
    model.note_parity(cycles=2)
    assert model.reg_read(0x04C) == (3, False)
    assert model.reg_read(0x020)[0] == 1 << 6
    assert model.reg_write(0x04C, 0x1234_5678) is False
    assert model.reg_read(0x04C)[0] == 0
    assert model.reg_read(0x020)[0] == 1 << 6
    model.note_parity(cycles=0x20000)
    assert model.reg_read(0x04C)[0] == 0xFFFF
    model.reg_write(0x04C, 0, strb=0)
    assert model.reg_read(0x04C)[0] == 0xFFFF


def test_parity_irq_bit(model):
    model.reg_write(0x024, 0xFFFF_FFFF)
    assert model.reg_read(0x024)[0] == 0x7F
    assert not model.irq
    model.note_parity()
    assert model.irq
    model.reg_write(0x020, 1 << 6, strb=0x2)
    assert model.reg_read(0x020)[0] == 1 << 6
    model.reg_write(0x020, 1 << 6, strb=0x1)
    assert model.reg_read(0x020)[0] == 0
    assert not model.irq
    model.note_parity(cycles=0)
    assert model.reg_read(0x020)[0] == 0


def test_irq_output(model):
    model.rx_packet(3, [20, EOP])
    assert not model.irq
    model.reg_write(0x024, 1 << 4)
    assert model.irq
    model.reg_write(0x020, 1 << 4)
    assert not model.irq


def test_table_window(model):
    assert model.reg_write(table_address(60), 0xFFFF_FFFF) is False
    assert model.reg_read(table_address(60)) == (0x7FFFF, False)
    assert model.reg_write(table_address(60), 0, strb=0x7) is True
    assert model.reg_read(table_address(60)) == (0x7FFFF, False)


def test_link_status(model):
    model.set_link(3, False)
    model.set_link(16, False)
    assert model.reg_read(0x008)[0] == 0x1FFFF & ~(1 << 3 | 1 << 16)


def test_reset_keeps_links(model):
    model.set_link(3, False)
    model.reg_write(0x004, 0x3)
    model.reg_write(table_address(40), entry({1}))
    model.rx_packet(2, [20, EOP])
    model.timecode_in({1: 1})
    model.reset()
    assert model.reg_read(0x004)[0] == 0x1FFFF
    assert model.reg_read(table_address(40))[0] == 0
    assert model.reg_read(0x044)[0] == 0
    assert model.reg_read(0x018)[0] == 0
    assert model.reg_read(0x008)[0] == 0x1FFFF & ~(1 << 3)


# TABLE ERRORS

def test_single_bit_error_corrected(model):
    model.reg_write(table_address(70), entry({2}))
    model.inject_table_error(70 - 32, bits=1)
    assert model.rx_packet(1, [70, 5, EOP])[0].ports == {2}
    assert model.reg_read(0x034)[0] == 1
    assert model.reg_read(0x03C)[0] == 38
    assert model.reg_read(0x020)[0] == 1 << 1


def test_double_bit_error_discards(model):
    model.reg_write(table_address(70), entry({2}))
    model.inject_table_error(38, bits=2)
    assert model.rx_packet(1, [70, 5, EOP]) == []
    assert model.reg_read(0x038)[0] == 1
    assert model.reg_read(0x044)[0] == 0
    assert model.reg_read(0x020)[0] == 1 << 2
    assert model.reg_read(table_address(70)) == (0, True)
    assert model.reg_read(0x038)[0] == 1

    model.reg_write(table_address(70), entry({2}))
    assert model.rx_packet(1, [70, 5, EOP])[0].ports == {2}


def test_scrub_repairs_single_error(model):
    model.inject_table_error(10, bits=1)
    model.note_scrub(10)
    model.note_scrub(10)
    assert model.reg_read(0x034)[0] == 1


# COMMANDS

def test_command_write_reply(model):
    command = build_command([3], 0x02, 0x024, 0x0000_003F)
    assert command == [0, 1, 3, 0x02, 0x00, 0x24, 0, 0, 0, 0x3F, bitwise_crc8(command[1:10]), EOP]
    out = model.rx_packet(9, command)
    assert out == [Packet(0, reply_chars([], 0x00, 0x02, 0x024, 0x3F), {3}, False)]
    assert model.reg_read(0x024)[0] == 0x3F


def test_command_read_reply_with_long_path(model):
    out = model.rx_packet(1, build_command([2, 7, 7, 1], 0x01, 0x00C, 0xDEAD_BEEF))
    assert out[0].chars == reply_chars([7, 7, 1], 0x00, 0x01, 0x00C, 4000)
    assert out[0].ports == {2}
    assert out[0].src == 0


def test_command_table_write_and_logical_reply(model):
    model.rx_packet(1, build_command([4], 0x02, table_address(200), entry({8}, delete=True)))
    out = model.rx_packet(1, build_command([200, 33], 0x01, table_address(200)))
    assert out[0].chars == reply_chars([33], 0x00, 0x01, table_address(200), entry({8}, delete=True))
    assert out[0].ports == {8}


@pytest.mark.parametrize("case, status", [
    ("crc", 0x01), ("short", 0x02), ("long", 0x02), ("opcode", 0x03),
    ("unmapped", 0x04), ("high_address", 0x04), ("write_high_address", 0x04),
])
def test_command_errors(model, case, status):
    opcode, address, data = 0x02, 0x024, 0x15
    if case == "opcode":
        opcode = 0x07
    if case == "unmapped":
        address = 0x050
    if case in ("high_address", "write_high_address"):
        address = 0x1024
    command = build_command([5], opcode, address, data)
    if case == "crc":
        command[-2] ^= 0x40
    if case == "short":
        command = command[:-3] + [EOP]
    if case == "long":
        command = command[:-1] + [0x00, EOP]

    body = command[1:-1]
    fields = (body[2:9] + [0] * 7)[:7]
    expected = reply_chars([], status, fields[0], fields[1] << 8 | fields[2],
                           int.from_bytes(bytes(fields[3:7]), "big"))
    assert model.rx_packet(2, command) == [Packet(0, expected, {5})]
    assert model.reg_read(0x024)[0] == 0


def test_command_uncorrectable_read(model):
    model.inject_table_error(3, bits=2)
    out = model.rx_packet(2, build_command([5], 0x01, table_address(35), 0x1234))
    assert out[0].chars == reply_chars([], 0x05, 0x01, table_address(35), 0x1234)
    assert model.reg_read(0x038)[0] == 0
    assert model.reg_read(0x020)[0] == 0


def test_configuration_read_corrects_without_count(model):
    model.reg_write(table_address(90), entry({4}, high=True))
    model.inject_table_error(58, bits=1)
    assert model.reg_read(table_address(90)) == (entry({4}, high=True), False)
    assert model.reg_read(0x034)[0] == 0


@pytest.mark.parametrize("chars", [
    [0, EOP],
    [0, 0, 0x01, 0x00, 0x00, 0, 0, 0, 0, 0x00, EOP],
    build_command([1] * 9, 0x01, 0x000),
    [0, 3, 1, 2, EOP],
    build_command([4], 0x02, 0x024, 0x3F, end=EEP),
])
def test_command_dropped(model, chars):
    assert model.rx_packet(2, chars) == []
    assert model.reg_read(0x048)[0] == 1
    assert model.reg_read(0x020)[0] == 1 << 5
    assert model.reg_read(0x024)[0] == 0


def test_command_cut_is_dropped(model):
    assert model.rx_packet(2, build_command([4], 0x02, 0x024, 0x3F)[:-1], cut=True) == []
    assert model.reg_read(0x048)[0] == 1
    assert model.reg_read(0x024)[0] == 0


def test_command_disabling_reply_port(model):
    out = model.rx_packet(2, build_command([4], 0x02, 0x004, 0x1FFFF & ~(1 << 4)))
    assert out == []
    assert model.reg_read(0x044)[0] == 1 << 0
    assert model.reg_read(0x004)[0] == 0x1FFFF & ~(1 << 4)


def test_reply_to_config_port_is_invalid(model):
    assert model.rx_packet(2, build_command([0], 0x01, 0x000)) == []
    assert model.reg_read(0x044)[0] == 1


def test_command_clears_invalid_flag(model):
    model.rx_packet(6, [20, EOP])
    out = model.rx_packet(6, build_command([6], 0x02, 0x044, 0xFFFF_FFFF))
    assert out[0].ports == {6}
    assert model.reg_read(0x044)[0] == 0


# TIME-CODES

def test_timecode_in_sequence(model):
    model.set_link(9, False)
    model.reg_write(0x004, 0x1FFFF & ~(1 << 10))
    out = model.timecode_in({3: 0xC1})
    assert out == {port: 0xC1 for port in ALL_LINKS - {3, 9, 10}}
    assert model.reg_read(0x018)[0] == 0xC1


def test_timecode_out_of_sequence(model):
    assert model.timecode_in({3: 5}) == {}
    assert model.reg_read(0x018)[0] == 5
    assert set(model.timecode_in({4: 6})) == ALL_LINKS - {4}


def test_timecode_wraps(model):
    model.timecode_in({1: 63})
    assert model.timecode_in({2: 0x40})[1] == 0x40


def test_timecode_simultaneous(model):
    model.timecode_in({1: 5})
    out = model.timecode_in({2: 9, 6: 6, 8: 6 | 0x80})
    assert out == {port: 6 for port in ALL_LINKS - {6}}
    assert model.reg_read(0x018)[0] == 6

    assert model.timecode_in({12: 20, 4: 30}) == {}
    assert model.reg_read(0x018)[0] == 30
    assert set(model.timecode_in({16: 31, 3: 31})) == ALL_LINKS - {3}


def test_timecode_filtered_later(model):
    copies = model.timecode_in({2: 0x41}, filtered=False)
    assert copies == {port: 0x41 for port in ALL_LINKS - {2}}
    assert model.reg_read(0x018)[0] == 0x41

    # link 5 lost and link 7 disabled before the copies are filtered
    model.set_link(5, False)
    model.reg_write(0x004, 0x1FFFF & ~(1 << 7))
    assert model.timecode_fanout(copies) == {port: 0x41 for port in ALL_LINKS - {2, 5, 7}}


def test_timecode_removed():
    model = RouterModel(timecode=False)
    assert model.timecode_in({1: 1}) == {}
    assert model.reg_read(0x018)[0] == 0


# SCOREBOARD

def packet(src, chars, ports):
    return Packet(src, [*chars, EOP], ports)


def test_scoreboard_exact_and_done():
    board = Scoreboard()
    board.expect(packet(1, [1, 2], {4}))
    with pytest.raises(AssertionError):
        board.check_done()
    board.observe(4, [1, 2, EOP])
    board.check_done()
    with pytest.raises(AssertionError):
        board.observe(4, [1, 2, EOP])


def test_scoreboard_wrong_port_and_data():
    board = Scoreboard()
    board.expect(packet(1, [1, 2], {4, 5}))
    with pytest.raises(AssertionError):
        board.observe(6, [1, 2, EOP])
    with pytest.raises(AssertionError):
        board.observe(4, [1, 3, EOP])
    with pytest.raises(AssertionError):
        board.observe(4, [1, 2, EEP])
    board.observe(5, [1, 2, EOP])


def test_scoreboard_order_per_input_and_output():
    board = Scoreboard()
    board.expect(packet(1, [1], {4}))
    board.expect(packet(1, [2], {4}))
    board.expect(packet(2, [3], {4}))
    board.observe(4, [3, EOP])
    with pytest.raises(AssertionError):
        board.observe(4, [2, EOP])
    board.observe(4, [1, EOP])
    board.observe(4, [2, EOP])
    board.check_done()


def test_scoreboard_order_free_across_outputs():
    board = Scoreboard()
    board.expect(packet(1, [1], {4}))
    board.expect(packet(1, [2], {5}))
    board.observe(5, [2, EOP])
    board.observe(4, [1, EOP])
    board.check_done()


def test_scoreboard_group_order_bans_port():
    board = Scoreboard()
    board.expect(packet(1, [1], {4, 5}))
    board.expect(packet(1, [2], {4, 5}))
    board.observe(4, [2, EOP])
    with pytest.raises(AssertionError):
        board.observe(4, [1, EOP])
    board.observe(5, [1, EOP])
    board.check_done()


def test_scoreboard_group_order_violation():
    board = Scoreboard()
    board.expect(packet(1, [1], {4, 5}))
    board.expect(packet(1, [2], {4}))
    board.expect(packet(1, [3], {5}))
    board.observe(4, [2, EOP])
    with pytest.raises(AssertionError):
        board.observe(5, [3, EOP])


def test_scoreboard_repeated_payloads():
    board = Scoreboard()
    for src in (1, 2, 1, 2):
        board.expect(packet(src, [7, 7], {3, 4}))
    board.expect(packet(1, [7, 7], {3}))
    for port in (4, 3, 3, 4, 3):
        board.observe(port, [7, 7, EOP])
    board.check_done()
    with pytest.raises(AssertionError):
        board.observe(3, [7, 7, EOP])


def test_scoreboard_prefers_constrained_candidate():
    board = Scoreboard()
    board.expect(packet(2, [9], {3, 4}))
    board.expect(packet(1, [9], {3}))
    board.observe(3, [9, EOP])
    board.observe(4, [9, EOP])
    board.check_done()


def test_scoreboard_truncation():
    board = Scoreboard()
    board.expect(packet(1, [1, 2, 3], {4}), may_truncate=True)
    board.expect(packet(1, [5], {4}), may_truncate=True)
    board.expect(packet(1, [6], {4}), may_truncate=True)
    board.observe(4, [1, EEP])
    board.observe(4, [EEP])
    with pytest.raises(AssertionError):
        board.observe(4, [6, 1, EEP])
    board.observe(4, [6, EOP])
    assert board.check_done()["truncated"] == 2


def test_scoreboard_cut_and_vanish():
    board = Scoreboard()
    board.expect(packet(1, [1, 2, 3], {4}), may_cut=True)
    board.expect(packet(1, [4], {4}), may_cut=True)
    board.expect(packet(2, [5], {4}), may_vanish=True)
    board.expect(packet(3, [6], {4}))
    board.observe(4, [1, 2], cut=True)
    with pytest.raises(AssertionError):
        board.observe(4, [6, 6], cut=True)
    board.observe(4, [6, EOP])
    stats = board.check_done()
    assert stats["cut"] == 1
    assert stats["unmatched_optional"] == 2


def test_scoreboard_cut_of_strict_packet_fails():
    board = Scoreboard()
    board.expect(packet(1, [1, 2, 3], {4}))
    with pytest.raises(AssertionError):
        board.observe(4, [1, 2], cut=True)


def test_scoreboard_identical_run_keeps_lenient_slot():
    board = Scoreboard()
    board.expect(packet(1, [8], {4}), may_vanish=True)
    board.expect(packet(1, [8], {4}))
    board.observe(4, [8, EOP])
    board.check_done()

    board = Scoreboard()
    board.expect(packet(1, [8], {4}))
    board.expect(packet(1, [8], {4}), may_truncate=True)
    board.observe(4, [EEP])
    board.observe(4, [8, EOP])
    board.check_done()


def test_scoreboard_vanished_older_packet():
    board = Scoreboard()
    board.expect(packet(1, [1], {4}), may_vanish=True)
    board.expect(packet(1, [2], {4}))
    board.expect(packet(1, [1], {4}))
    board.observe(4, [2, EOP])
    board.observe(4, [1, EOP])
    assert board.check_done()["vanished"] == 1


def traffic(model, generator, count, empty_share=0.15):
    """Packets from random inputs to paths and a four-port group, and the order in which a
    router with FIFO outputs could send them."""
    model.reg_write(table_address(64), entry({5, 6, 7, 8}, delete=True))
    model.reg_write(table_address(65), entry({7, 8, 9, 10}, delete=True))
    queues = {port: [] for port in range(1, 17)}
    events = []
    sent = 0
    while sent < count or any(queues.values()):
        for src in range(1, 17):
            if sent < count and generator.random() < 0.1:
                header = generator.choice([64, 65, generator.randrange(1, 17)])
                length = 0 if generator.random() < empty_share else generator.randrange(1, 7)
                payload = [generator.randrange(256) for _ in range(length)]
                for pkt in model.rx_packet(src, [header, *payload, EOP]):
                    events.append(("expect", pkt))
                    queues[generator.choice(sorted(pkt.ports))].append(pkt)
                sent += 1
        for port, queue in queues.items():
            if queue and generator.random() < 0.3:
                pkt = queue.pop(0)
                events.append(("observe", port, pkt.chars, pkt))
    return events


def replay(events):
    board = Scoreboard()
    for event in events:
        if event[0] == "expect":
            board.expect(event[1])
        else:
            board.observe(event[1], event[2])
    return board


def test_scoreboard_random_traffic(model):
    events = traffic(model, random.Random(3), 400)
    stats = replay(events).check_done()
    assert stats["exact"] == 400
    assert stats["undecided"] > 0


def test_scoreboard_random_traffic_faults(model):
    events = traffic(model, random.Random(4), 200, empty_share=0)
    observed = [index for index, event in enumerate(events) if event[0] == "observe"]

    corrupt = list(events)
    _, port, chars, pkt = corrupt[observed[50]]
    corrupt[observed[50]] = ("observe", port, [chars[0] ^ 1, *chars[1:]], pkt)
    with pytest.raises(AssertionError):
        replay(corrupt)

    twice = events[:observed[40] + 1] + [events[observed[40]]] + events[observed[40] + 1:]
    with pytest.raises(AssertionError):
        replay(twice)

    expected_at = {id(event[1]): index for index, event in enumerate(events) if event[0] == "expect"}
    first, second = next((first, second) for first in observed for second in observed
                         if first < second and events[first][1] == events[second][1]
                         and events[first][3].src == events[second][3].src
                         and expected_at[id(events[second][3])] < first)
    swapped = list(events)
    swapped[first], swapped[second] = events[second], events[first]
    assert events[first][3].chars != events[second][3].chars
    with pytest.raises(AssertionError, match="younger packet of its input already left"):
        replay(swapped)

    lost = [event for index, event in enumerate(events) if index != observed[60]]
    with pytest.raises(AssertionError):
        replay(lost).check_done()

    wrong_port = list(events)
    _, port, chars, pkt = wrong_port[observed[70]]
    wrong_port[observed[70]] = ("observe", 1 if port != 1 else 2, chars, pkt)
    with pytest.raises(AssertionError):
        replay(wrong_port)


def test_scoreboard_identical_packets_adversarial_order():
    board = Scoreboard()
    generator = random.Random(5)
    sent = []
    for _ in range(40):
        src = generator.randrange(1, 9)
        ports = generator.choice([{5}, {6}, {5, 6, 7, 8}, {7, 8}])
        chars = generator.choice([[], [0], [0, 0]])
        pkt = packet(src, chars, ports)
        board.expect(pkt)
        sent.append((generator.choice(sorted(ports)), pkt))
    for port in (8, 7, 6, 5):
        for chosen, pkt in sent:
            if chosen == port:
                board.observe(port, pkt.chars)
    board.check_done()


def test_scoreboard_rejects_malformed_input():
    board = Scoreboard()
    with pytest.raises(ValueError):
        board.expect(Packet(1, [1, 2], {4}))
    with pytest.raises(ValueError):
        board.expect(Packet(1, [1, EOP], set()))
    with pytest.raises(ValueError):
        board.observe(4, [1, EOP], cut=True)
    with pytest.raises(ValueError):
        board.observe(4, [1, EOP, 2, EOP])
    assert board.observe(4, [], cut=True) is None
    assert board.stats["empty cut"] == 1


def test_scoreboard_log_hook():
    lines = []
    board = Scoreboard(log=lines.append)
    board.expect(packet(1, [1], {4}))
    assert board.observe(4, [1, EOP]) == packet(1, [1], {4})
    assert len(lines) == 2
    assert "outstanding" not in board.report()


def test_table_race_gives_two_predictions(model):
    model.reg_write(table_address(80), entry({3}))
    before = copy.deepcopy(model)
    model.reg_write(table_address(80), entry({4}))
    board = Scoreboard()
    old, new = before.rx_packet(1, [80, 9, EOP])[0], model.rx_packet(1, [80, 9, EOP])[0]
    board.expect(old, may_vanish=True)
    board.expect(new, may_vanish=True)
    board.observe(4, [80, 9, EOP])
    assert board.check_done()["unmatched_optional"] == 1


def test_upsets_in_one_cycle():
    model = RouterModel(tmr=True)
    # one replica, several registers and bits: that replica once
    assert model.note_upset_cycle([("x", 2, 0), ("y", 2, 5)]) == 2
    # replicas a and c of different registers: both pairs differ, so b is charged
    assert model.note_upset_cycle([("x", 0, 1), ("y", 2, 3)]) == 1
    assert model.note_upset_cycle([("x", 0, 1), ("y", 1, 3), ("z", 2, 0)]) == 1
    # a and b flipped in the same bit leave b and c differing, so c is charged
    assert model.note_upset_cycle([("x", 0, 4), ("x", 1, 4)]) == 2
    # the same bit of one replica flipped twice is no upset
    assert model.note_upset_cycle([("x", 1, 4), ("x", 1, 4)]) is None
    assert [model.reg_read(0x028 + 4 * replica)[0] for replica in range(3)] == [0, 2, 2]
    with pytest.raises(ValueError):
        model.note_upset_cycle([("x", 3, 0)])


def test_scrub_period_upset():
    model = RouterModel(tmr=True)
    model.reg_write(0x014, 77)
    model.upset_register(0x014)
    assert model.reg_read(0x014)[0] == 1024
    assert model.reg_read(0x04C)[0] == 1
    assert model.reg_read(0x020)[0] == 1 << 6
    with pytest.raises(ValueError):
        model.upset_register(0x010)
