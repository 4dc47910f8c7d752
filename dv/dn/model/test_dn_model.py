import pytest

from dn_model import (
    AGE_PERIOD, BUILD, COUNTERS, CTRL, EEP, EOP, ID, ID_VALUE, IRQ_ENABLE, IRQ_STATUS, NODE_ADDR, STATUS,
    TEST_CONFIG, TIMEOUT_LIMIT, TIMEOUT_PRESCALE, TWINS, Copy, DnConfig, DnModel, TwinFilter, copy_tag, tag_chars,
)


# Ticks every 4 cycles and steps every 4 ticks, so that aging steps fall in cycles 16, 32, ...
SHORT = DnConfig(age_tick_cycles=4, age_max=4)


def good_copy(net, source, sequence, body=(), dest=32, cycle=0):
    return Copy(net, [*tag_chars(dest, source, sequence), *body, EOP], cycle=cycle)


def judge(model, *copies, eop=None):
    """Copies whose EOPs are taken in cycle `eop` (the next by default), run until all are judged."""
    eop = model.now + 1 if eop is None else eop
    model.advance(eop - 1)
    for copy in copies:
        copy.cycle = eop
        assert model.receive(copy) == "check", copy
        model.ask(copy)
    judged, _ = model.advance(eop + 1 + len(copies))
    assert sorted(map(id, judged)) == sorted(map(id, copies)), judged
    return judged


# REGISTERS

def test_reset_values():
    model = DnModel()
    assert model.reg_read(ID) == (ID_VALUE, False)
    assert model.reg_read(CTRL) == (3, False)
    assert model.reg_read(NODE_ADDR) == (32, False)
    assert model.reg_read(TIMEOUT_PRESCALE) == (4000, False)
    assert model.reg_read(TIMEOUT_LIMIT) == (8, False)
    assert model.reg_read(AGE_PERIOD) == (16, False)
    assert model.reg_read(BUILD) == (1 | 16 << 8 | 16 << 16, False)
    assert model.reg_read(STATUS) == (0x13, False)
    for addr in COUNTERS:
        assert model.reg_read(addr) == (0, False)
    assert DnModel(DnConfig(tmr=False)).reg_read(BUILD)[0] == 255 << 8 | 1024 << 16


def test_unmapped_and_read_only():
    model = DnModel()
    for addr in (0x028, 0x03C, 0x084, 0x400, 0xFFC):
        assert model.reg_read(addr) == (0, True)
        assert model.reg_write(addr, 1) is True
    assert model.reg_write(ID, 0) is False
    assert model.reg_read(ID)[0] == ID_VALUE
    assert model.reg_read(NODE_ADDR | 3)[0] == 32


def test_byte_lanes():
    model = DnModel()
    model.reg_write(TIMEOUT_PRESCALE, 0x1234, strb=0x2)
    assert model.reg("TIMEOUT_PRESCALE") == (4000 & 0xFF) | 0x1200
    model.reg_write(TIMEOUT_PRESCALE, 0xFFFF_FFFF, strb=0x0)
    assert model.reg("TIMEOUT_PRESCALE") == (4000 & 0xFF) | 0x1200
    model.reg_write(NODE_ADDR, 0x55AA, strb=0x2)
    assert model.reg("NODE_ADDR") == 32


def test_age_period_clamp():
    model = DnModel()
    model.reg_write(AGE_PERIOD, 0)
    assert model.reg("AGE_PERIOD") == 1
    model.reg_write(AGE_PERIOD, 200)
    assert model.reg("AGE_PERIOD") == 16
    model.reg_write(AGE_PERIOD, 7, strb=0xE)
    assert model.reg("AGE_PERIOD") == 16
    model.reg_write(AGE_PERIOD, 7)
    assert model.reg("AGE_PERIOD") == 7


def test_counters_saturate_and_clear():
    model = DnModel()
    model.count(TWINS, 0x1_0005)
    assert model.reg("TWINS") == 0xFFFF
    model.reg_write(TWINS, 0, strb=0)
    assert model.reg("TWINS") == 0xFFFF
    model.reg_write(TWINS, 0, strb=0x8)
    assert model.reg("TWINS") == 0


def test_irq_w1c():
    model = DnModel()
    model.receive(Copy(0, [1, 2, EOP]))
    assert model.reg("IRQ_STATUS") == 1 << 4
    assert not model.irq
    model.reg_write(IRQ_ENABLE, 0x10)
    assert model.irq
    model.reg_write(IRQ_STATUS, 0x10, strb=0x2)
    assert model.irq
    model.reg_write(IRQ_STATUS, 0x10, strb=0x1)
    assert not model.irq


# TRANSMIT

def test_host_packets():
    model = DnModel()
    for chars in ([EOP], [EEP], [31, EOP], [255, 1, EOP], [0, EOP]):
        assert not model.host_packet(chars).valid
    assert model.reg("TX_DISCARDED") == 5
    packet = model.host_packet([40, 7, 8, EOP])
    copies = model.choose(packet)
    assert copies == {0: [40, 32, 0, 0, 7, 8, EOP], 1: [40, 32, 0, 0, 7, 8, EOP]}
    assert model.reg("SENT_A") == model.reg("SENT_B") == 1


def test_copy_choice_and_sequence():
    model = DnModel()
    model.reg_write(CTRL, 0x2)
    packet = model.host_packet([50, 0x1FE | 1])
    assert model.choose(packet) == {1: [50, 32, 0, 0, EEP]}
    model.reg_write(CTRL, 0x3)
    model.link_up[1] = False
    model.skip_sequence(0xFFFE)
    assert model.choose(model.host_packet([51, EOP]))[0][2:4] == [0xFF, 0xFF]
    assert model.choose(model.host_packet([51, EOP]))[0][2:4] == [0, 0]
    with pytest.raises(ValueError):
        model.link_up[0] = False
        model.choose(model.host_packet([51, EOP]))


# RECEIVE

def test_classify():
    model = DnModel()
    cases = [
        (Copy(0, [32, 40, 0, EEP]), "cut"),
        (Copy(0, [32, 40], cut=True), "cut"),
        (Copy(0, [], cut=True), "none"),
        (Copy(0, [EOP]), "bad"),
        (Copy(0, [32, 40, 0, EOP]), "bad"),
        (Copy(0, [33, 40, 0, 0, EOP]), "bad"),
        (Copy(1, [32, 31, 0, 0, EOP]), "bad"),
        (Copy(1, [32, 255, 0, 0, EOP]), "bad"),
        (Copy(1, [32, 40, 0, 0, *[0] * 1020, EOP]), "check"),
        (Copy(1, [32, 40, 0, 0, *[0] * 1021, EOP]), "bad"),
        (Copy(1, [32, 40, 0, 0, EOP], node_addr=33), "bad"),
    ]
    for copy, outcome in cases:
        assert model.receive(copy) == outcome, copy
    assert (model.reg("CUT_A"), model.reg("CUT_B"), model.reg("BAD_A"), model.reg("BAD_B")) == (2, 0, 3, 4)


def test_twins_in_either_order():
    model = DnModel()
    first = good_copy(1, 40, 7, [1, 2])
    second = good_copy(0, 40, 7, [1, 2])
    judge(model, first)
    judge(model, second)
    assert (first.outcome, second.outcome) == ("commit", "twin")
    assert model.reg("TWINS") == 1
    assert model.deliver([32, 40, 0, 7, 1, 2, EOP]) == 1
    with pytest.raises(AssertionError):
        model.deliver([32, 40, 0, 7, 1, 2, EOP])


def test_same_cycle_arbitration():
    model = DnModel()
    judge(model, good_copy(1, 40, 100))
    a, b = good_copy(0, 40, 1), good_copy(1, 40, 1)
    assert judge(model, b, a) == [a, b]
    assert (a.outcome, b.outcome) == ("commit", "twin")
    judge(model, good_copy(0, 40, 101))
    a, b = good_copy(0, 40, 2), good_copy(1, 40, 2)
    assert judge(model, a, b) == [b, a]
    assert (a.outcome, b.outcome) == ("twin", "commit")


def test_verdict_timing():
    model = DnModel()
    model.release(0)
    copy = good_copy(0, 40, 1, cycle=10)
    model.receive(copy)
    model.ask(copy)
    assert model.advance(11) == ([], [])
    assert model.advance(12) == ([copy], [])
    assert model.pending[0][0].commit_cycle == 12

    # EOPs in the same cycle: the second waits one cycle for the grant
    a, b = good_copy(0, 41, 1, cycle=20), good_copy(1, 41, 2, cycle=20)
    for copy in (a, b):
        model.receive(copy)
        model.ask(copy)
    assert model.advance(22)[0] == [b]
    assert model.advance(23)[0] == [a]

    # adjacent EOPs: each is judged two cycles after its own
    a, b = good_copy(0, 42, 1, cycle=30), good_copy(1, 42, 1, cycle=31)
    for copy in (a, b):
        model.receive(copy)
        model.ask(copy)
    assert model.advance(32)[0] == [a] and model.advance(33)[0] == [b]
    assert (a.outcome, b.outcome) == ("commit", "twin")


def test_filter_ring():
    table = TwinFilter(4)
    for seq in range(4):
        assert table.check((40, seq)) == ("commit", False, False)
    assert table.check((40, 1)) == ("twin", False, False)
    # the freed entry 1 is not reused before the pointer comes round to it
    assert table.check((40, 9)) == ("commit", True, False)
    assert table.slots[0].sequence == 9 and table.slots[1] is None
    assert table.check((40, 10)) == ("commit", False, False)
    assert table.slots[1].sequence == 10
    assert table.check((40, 11)) == ("commit", True, False)
    assert table.slots[2].sequence == 11
    assert not table.holds((40, 0)) and not table.holds((40, 2)) and table.holds((40, 3))


def test_filter_parity():
    table = TwinFilter(4)
    for seq in range(3):
        table.check((40, seq))

    # a hit on the failing entry alone commits and writes the tag there, the pointer staying
    table.upset(0, (40, 7))
    assert table.check((40, 7)) == ("commit", False, True)
    assert table.index((40, 7)) == 0 and table.slots[0].parity_ok and table.pointer == 3
    assert table.check((40, 7)) == ("twin", False, False)

    # a good hit wins, and the failing entry is freed as well
    table.upset(1, (40, 2))
    assert table.check((40, 2)) == ("twin", False, True)
    assert table.slots[1] is None and table.slots[2] is None


def test_parity_counts():
    model = DnModel()
    judge(model, good_copy(0, 40, 1))
    model.filter.upset(model.filter.index((40, 1)), (40, 3))
    judge(model, good_copy(0, 40, 3))
    assert model.reg("PARITY_ERRORS") == 1 and model.reg("IRQ_STATUS") & 1 << 1
    assert [d.tag for d in model.waiting()] == [(40, 1), (40, 3)]


def test_aging_schedule():
    model = DnModel(SHORT)
    model.release(100)
    assert model.next_step() == 116
    _, steps = model.advance(150)
    assert steps == [(116, 0), (132, 0), (148, 0)]
    assert model.next_step() == 164
    model.advance(163)
    assert model.step_due == 164 and model.next_step() == 164


def test_aging_lifetime():
    model = DnModel(SHORT)
    model.release(0)
    judge(model, good_copy(0, 40, 1), eop=3)
    assert model.advance(16)[1] == [(16, 0)]
    assert model.filter.find((40, 1)).aged
    assert model.advance(32)[1] == [(32, 1)]
    assert model.reg("EXPIRIES") == 1
    assert model.reg("EVICTIONS") == 0


def test_verdict_and_step_same_cycle():
    # a twin judged in the cycle of the step that would free its entry is dropped first
    model = DnModel(SHORT)
    model.release(0)
    judge(model, good_copy(0, 40, 1), eop=3)
    twin = good_copy(1, 40, 1)
    judge(model, twin, eop=30)
    assert twin.outcome == "twin" and model.reg("EXPIRIES") == 0

    # one cycle later the step has freed it
    model = DnModel(SHORT)
    model.release(0)
    judge(model, good_copy(0, 40, 1), eop=3)
    twin = good_copy(1, 40, 1)
    judge(model, twin, eop=31)
    assert twin.outcome == "commit" and model.reg("EXPIRIES") == 1

    # an entry written in the cycle of a step keeps its age bit clear through that step
    for eop, aged in ((13, True), (14, False)):
        model = DnModel(SHORT)
        model.release(0)
        judge(model, good_copy(0, 40, 1), eop=eop)
        model.advance(16)
        assert model.filter.find((40, 1)).aged is aged, eop


def test_near_step_counts():
    model = DnModel(SHORT)
    model.release(0)
    judge(model, good_copy(0, 40, 1), eop=3)
    judge(model, good_copy(0, 40, 2), eop=8)
    assert model.near_step == 0
    # a hit on an aged entry 2 cycles before the step that frees it
    judge(model, good_copy(1, 40, 1), eop=28)
    # a miss on a tag freed 3 cycles before
    judge(model, good_copy(1, 40, 2), eop=33)
    assert (model.near_step, model.turned) == (2, 2)


def test_age_period_write_applies_at_step():
    model = DnModel(DnConfig(age_tick_cycles=2, age_max=8))
    model.release(0)
    model.advance(5)
    model.reg_write(AGE_PERIOD, 2)
    _, steps = model.advance(30)
    assert [cycle for cycle, _ in steps] == [16, 20, 24, 28]


def test_quiet_time():
    model = DnModel(TEST_CONFIG)
    model.release(0)
    assert TEST_CONFIG.quiet_cycles == 768
    model.advance(766)
    assert model.reg("STATUS") & 0x10
    model.advance(767)
    assert not model.reg("STATUS") & 0x10


def test_merge_and_delivered():
    model = DnModel()
    judge(model, good_copy(0, 40, 1, [5]))
    judge(model, good_copy(1, 41, 1, [6]))
    assert model.deliver([32, 41, 0, 1, 6, EOP]) == 1
    assert model.deliver([32, 40, 0, 1, 5, EOP]) == 0
    assert model.reg("DELIVERED") == 2


def test_reset_empties_everything():
    model = DnModel()
    judge(model, good_copy(0, 40, 1))
    model.choose(model.host_packet([40, EOP]))
    model.reset()
    assert model.filter.used == 0 and model.sequence == 0 and not model.waiting()
    assert model.reg("SENT_A") == 0


def test_copy_tag():
    assert copy_tag([32, 40, 1, 2]) == (40, 0x102)
    assert copy_tag([32, 40, 1]) is None
