import collections

import cocotb
from upsets import find_protected

from dn_env import DnEnv
from dn_upsets import flip_at
from dn_model import (
    AGE_PERIOD, COUNT_MAX, COUNTERS, CTRL, DISAGREE_0, EEP, EOP, ID, ID_VALUE, IRQ_ENABLE, NETS, NODE_ADDR,
    PARITY_ERRORS, REGISTER_NAMES, STATUS, TIMEOUT_LIMIT, TIMEOUT_PRESCALE,
)

COUNT_W = 16
NEAR_FULL = COUNT_MAX - 1  # every counter is preloaded here, so that two events saturate it
SETTLE = 64                # cycles for a flipped parity-protected register to pass its check again
FAULT_COUNTERS = (PARITY_ERRORS, DISAGREE_0, DISAGREE_0 + 4, DISAGREE_0 + 8)


class CounterFlops:
    """The counter flops of the register block, written through VPI.

    The slot of each counter is found by the test itself: every slot gets a value of its own,
    and the counter that reads it back over APB names the slot."""

    def __init__(self, dut):
        try:
            self.handle = dut.u_dual_net.u_regs.u_counters.count_q
        except AttributeError as error:
            raise AssertionError("the counter flops u_regs.u_counters.count_q are not reachable through VPI "
                                 "(for Verilator, public_flat_rw on count_q of wwk_reg_counters)") from error
        self.width = len(self.handle)
        if self.width != COUNT_W * len(COUNTERS):
            raise AssertionError(f"count_q has {self.width} bits, expected {COUNT_W} for each of {len(COUNTERS)} counters")
        self.slots = {}

    def read(self):
        return int(self.handle.value)

    def write_slot(self, value, slot, count):
        shift = COUNT_W * slot
        return value & ~(COUNT_MAX << shift) | count << shift

    async def find_slots(self, env):
        marks = {slot: 0x1000 + slot for slot in range(len(COUNTERS))}
        value = self.read()
        for slot, mark in marks.items():
            value = self.write_slot(value, slot, mark)
        env.at(env.cycle + 1, lambda: setattr(self.handle, "value", value))
        await env.cycles(3)
        by_mark = {mark: slot for slot, mark in marks.items()}
        for addr in COUNTERS:
            got = await env.read(addr, check=False)
            if got not in by_mark:
                env.fail(f"{REGISTER_NAMES[addr]} reads {got:#06x}, no slot of count_q holds it")
            self.slots[addr] = by_mark.pop(got)
        env.log.info("counter slots: %s", {REGISTER_NAMES[addr]: slot for addr, slot in self.slots.items()})

    async def preload(self, env, addresses, count):
        """Set the counters at `addresses` to `count`, in the design and in the model."""
        value = self.read()
        for addr in addresses:
            value = self.write_slot(value, self.slots[addr], count)
        env.at(env.cycle + 1, lambda: setattr(self.handle, "value", value))
        await env.cycles(3)
        for addr in COUNTERS:
            if addr in addresses:
                env.model.regs[addr] = count
            else:
                env.model.regs[addr] = await env.read(addr, check=False)


async def abandon_both(env, rng):
    """Both copies of a long packet blocked until the timeout abandons them, then both networks back in service."""
    node = env.model.node_addr
    env.sinks[0].hold_after = rng.randint(6, 12)
    env.sinks[1].hold_after = rng.randint(14, 20)
    item = env.send([node, *[rng.randrange(256) for _ in range(150)], EOP])
    await env.until(lambda: item.end_cycle is not None, limit=3000)
    for net in NETS:
        env.model.abandon(net)
    await env.cycles(4)
    for sink in env.sinks:
        sink.hold = False
    await env.cycles(20)
    for net in NETS:
        env.model.abandon_done(net)
    assert not (await env.read(STATUS)) & 0xC, "a network still out of service after its EEP was taken"


async def fault_counters(env, rng):
    """Replica flips and parity flips until DISAGREE_0 to 2 and PARITY_ERRORS pass 0xFFFF."""
    found = find_protected(env.dut)
    registers = rng.sample(found.tmr, min(6, len(found.tmr)))
    for index, register in enumerate(registers):
        replica = index % 3
        bit = rng.randrange(register.width)
        flip_at(env, env.cycle + 1, register.name, lambda register=register, replica=replica, bit=bit: register.flip(replica, bit))
        env.model.count(DISAGREE_0 + 4 * replica)
        await env.cycles(8)

    # A flip that no consumer looks at may fail no check, so the flips go on until the count
    # reaches 0xFFFF. It must stay there through the flips after it.
    flips = rng.sample(found.parity, len(found.parity))
    value = await env.read(PARITY_ERRORS, check=False)
    while value != COUNT_MAX and flips:
        await flip_parity(env, rng, flips.pop())
        after = await env.read(PARITY_ERRORS, check=False)
        assert after >= value, f"PARITY_ERRORS went from {value:#06x} to {after:#06x}"
        value = after
    assert value == COUNT_MAX, f"PARITY_ERRORS is {value:#06x} after a flip of every parity register"
    for register in rng.sample(found.parity, min(4, len(found.parity))):
        await flip_parity(env, rng, register)
        value = await env.read(PARITY_ERRORS, check=False)
        assert value == COUNT_MAX, f"PARITY_ERRORS left 0xFFFF for {value:#06x} after a flip of {register.name}"
    env.model.count(PARITY_ERRORS, COUNT_MAX)


async def flip_parity(env, rng, register):
    bit = rng.randrange(register.bits)
    flip_at(env, env.cycle + 1, register.name, lambda: register.flip(bit))
    await env.cycles(SETTLE)


@cocotb.test()
async def test_counters_saturate(dut):
    """Every counter preloaded to 0xFFFE and given two or more events reads 0xFFFF and stays there."""
    env = DnEnv(dut, seed=1001, watchdog=40000)
    await env.start()
    await env.quiet_end()
    rng = env.rng
    node = env.model.node_addr
    flops = CounterFlops(dut)
    await flops.find_slots(env)
    counters = [addr for addr in COUNTERS if env.config.tmr or addr not in FAULT_COUNTERS]
    if not env.config.tmr:
        env.log.info("build without TMR: no replica or parity flop to upset, so PARITY_ERRORS and "
                     "DISAGREE_0 to 2 are left out")
    await flops.preload(env, counters, NEAR_FULL)

    # events the model counts from here, since its registers stop at 0xFFFF too
    events = collections.Counter()
    count = env.model.count

    def tally(addr, amount=1):
        events[addr] += amount
        count(addr, amount)

    env.model.count = tally

    # ABANDONED
    env.tx.strict = False
    env.tx.allow_abandon = {0, 1}
    await env.write(TIMEOUT_PRESCALE, 16)
    await env.write(TIMEOUT_LIMIT, 2)
    for _ in range(2):
        await abandon_both(env, rng)
    await env.write(TIMEOUT_LIMIT, 0)

    # SENT, TWINS, DELIVERED AND TX_DISCARDED
    for index in range(2):
        env.send([node, index, EOP])
        env.send([rng.randrange(32), EOP])
    await env.drain()

    # BAD AND CUT
    for net in NETS:
        for index in range(2):
            env.inject(net, [node, EOP], delay=8 * index)
            env.inject(net, [node, 40 + net, 0, index, EEP], delay=8 * index + 4)
    await env.drain()

    # EVICTIONS AND EXPIRIES
    # More first copies than filter entries inside one aging period, with no twin, so the
    # oldest are evicted and the rest expire within two periods, several at one step.
    remote = env.node(150)
    for _ in range(env.config.filter_entries + 4):
        remote.packet([rng.randrange(256)], nets=(rng.randrange(2),))
    await env.drain()
    await env.cycles(2 * env.config.age_max * env.config.age_tick_cycles + 40)

    if env.config.tmr:
        await fault_counters(env, rng)

    await env.drain()
    await env.check_counters()
    for addr in counters:
        got = await env.read(addr, check=False)
        assert got == COUNT_MAX, f"{REGISTER_NAMES[addr]} reads {got:#06x} after its events, not {COUNT_MAX:#06x}"
        if addr != PARITY_ERRORS:
            assert events[addr] >= 2, f"{REGISTER_NAMES[addr]} had {events[addr]} events, too few to pass 0xFFFF"


@cocotb.test()
async def test_loss_with_end_marker_waiting(dut):
    """Both links lost while the host packet's last characters wait at stalled codecs, at every depth of
    the stall: the rest of the packet is dropped through its end marker, and the next packet goes out whole."""
    env = DnEnv(dut, seed=1002, watchdog=40000)
    await env.start()
    await env.quiet_end()
    env.tx.strict = False
    rng = env.rng
    node = env.model.node_addr

    for length in (0, 1, 3):
        for taken in range(length + 8):
            for sink in env.sinks:
                sink.hold = taken == 0
                sink.hold_after = taken or None
            item = env.send([node, *[rng.randrange(256) for _ in range(length)], EOP])
            await env.cycles(12)
            env.drop_link(0, down=16)
            env.drop_link(1, err=False, down=16)
            await env.until(lambda: item.end_cycle is not None, limit=200)
            await env.cycles(20)
            for sink in env.sinks:
                sink.hold = False
                sink.hold_after = None
            after = env.send([node, length, taken, EOP])
            await env.drain()
            assert after.nets_seen == {0, 1}, f"packet after the loss went out on {after.nets_seen}"
    await env.finish()


@cocotb.test()
async def test_reset_in_quiet_time(dut):
    """A reset inside the quiet time, with a host packet waiting, starts the quiet time again: the packet
    offered again from the release is taken 3 x AgeMax aging ticks after it and carries sequence number 0."""
    env = DnEnv(dut, seed=1003, watchdog=20000)
    await env.start()
    node = env.model.node_addr
    quiet = env.config.quiet_cycles

    for offset in (quiet // 3, quiet - 20):
        item = env.send([node, offset & 0xFF, EOP])
        await env.until(lambda: env.cycle >= env.release + offset, limit=quiet)
        assert (await env.read(STATUS)) & 0x10, "STATUS shows no quiet time"
        assert item.first_cycle is None, "host character taken inside the quiet time"
        released = await env.reset(4)
        # the host is reset with the interface, so it offers its packet again
        item = env.send([node, offset & 0xFF, EOP])
        await env.until(lambda: item.first_cycle is not None, limit=quiet + 100)
        wait = item.first_cycle - released
        env.log.info("reset %d cycles into the quiet time: first host character taken %d cycles after the release",
                     offset, wait)
        assert wait == quiet, f"first host character taken {wait} cycles after the release, not {quiet}"
        await env.drain()
        assert [sink.copies[-1].chars[2:4] for sink in env.sinks] == [[0, 0], [0, 0]]
        await env.reset(4)
    await env.finish()


@cocotb.test()
async def test_reset_during_register_read(dut):
    """A reset that falls inside a read of ID, at each cycle of the transfer: the read ends within a few
    cycles of the release with the ID value, and the registers read their reset values."""
    env = DnEnv(dut, seed=1004, watchdog=20000)
    await env.start()
    registers = [CTRL, NODE_ADDR, AGE_PERIOD, IRQ_ENABLE, TIMEOUT_LIMIT, *COUNTERS]

    for delay in range(1, 6):
        await env.write(CTRL, 1)
        await env.write(NODE_ADDR, 77)
        await env.write(IRQ_ENABLE, 0x55)
        read = cocotb.start_soon(env.apb.read(ID))
        released = await env.reset(3, at=env.cycle + delay)
        data = int.from_bytes(await read, "little")
        env.log.info("reset %d cycles after the read was issued: read ended %d cycles after the release",
                     delay, env.cycle - released)
        assert data == ID_VALUE, f"ID read {data:#010x} across a reset"
        assert env.cycle - released <= 4, f"read ended {env.cycle - released} cycles after the release"
        await env.check_registers(registers)
    await env.finish()
