import copy

import cocotb

from apb_watch import ApbWatch
from builds import build_options, check_build
from env import Env
from model.wwk_model import (
    CMD_DROPPED, IRQ_ENABLE, IRQ_STATUS, LINK_STATUS, OP_READ, OP_WRITE, PORT_ENABLE,
    REGISTERS, SCRUB_PERIOD, TIMEOUT_LIMIT, TIMEOUT_PRESCALE,
)
from traffic import EEP, command, table_address

SOURCE = 2
REPLY_PORT = 3
LEAD = 10                 # idle cycles before the command's header
WINDOW = range(-7, 14)    # APB setup cycle minus the cycle of the command's EOP
SETUP_LEAD = 1            # a host request made in cycle n has its setup phase in cycle n + 1
TABLE_WAIT_LIMIT = 16     # table answer bound, on top of the RAM pipeline

ENTRY_A = table_address(90)
ENTRY_B = table_address(91)
ENTRY_C = table_address(200)

# name, APB access, command access; an access is (kind, address)
CASES = [
    ("same register, both write", ("write", SCRUB_PERIOD), ("write", SCRUB_PERIOD)),
    ("same register, APB reads", ("read", TIMEOUT_PRESCALE), ("write", TIMEOUT_PRESCALE)),
    ("same register, command reads", ("write", IRQ_ENABLE), ("read", IRQ_ENABLE)),
    ("counter cleared by APB, command reads", ("write", CMD_DROPPED), ("read", CMD_DROPPED)),
    ("counter cleared by command, APB reads", ("read", CMD_DROPPED), ("write", CMD_DROPPED)),
    ("different registers", ("write", IRQ_ENABLE), ("write", SCRUB_PERIOD)),
    ("same entry, both write", ("write", ENTRY_A), ("write", ENTRY_A)),
    ("same entry, APB reads", ("read", ENTRY_A), ("write", ENTRY_A)),
    ("same entry, command reads", ("write", ENTRY_A), ("read", ENTRY_A)),
    ("different entries", ("write", ENTRY_B), ("write", ENTRY_C)),
    ("APB entry, command register", ("write", ENTRY_B), ("write", SCRUB_PERIOD)),
    ("APB register, command entry", ("write", SCRUB_PERIOD), ("write", ENTRY_C)),
]


def is_table(addr):
    return addr >= 0x400


def random_value(rng, addr):
    if is_table(addr):
        return rng.getrandbits(19)
    if addr == SCRUB_PERIOD:
        return rng.randrange(2000, 0x10000)
    if addr == TIMEOUT_PRESCALE:
        return rng.randrange(64, 0x10000)
    return rng.getrandbits(32)


class Outcome:
    __slots__ = ("offset", "orders", "latency", "waits")

    def __init__(self, offset, orders, latency, waits):
        self.offset = offset
        self.orders = orders    # serial orders that explain what was seen
        self.latency = latency  # command EOP to first reply character
        self.waits = waits      # APB wait states

    def __repr__(self):
        orders = "/".join(sorted(self.orders))
        return f"{self.offset:+d}: {orders}, reply after {self.latency}, {self.waits} waits"


def predict(snapshot, apb, apb_value, chars, apb_first):
    model = copy.deepcopy(snapshot)

    def apb_step():
        kind, addr = apb
        if kind == "write":
            return model.reg_write(addr, apb_value), None
        data, error = model.reg_read(addr)
        return error, data

    if apb_first:
        apb_result = apb_step()
        replies = model.rx_packet(SOURCE, chars)
    else:
        replies = model.rx_packet(SOURCE, chars)
        apb_result = apb_step()
    return model, replies, apb_result


async def prepare(env, case):
    """Known start values for the addresses of a case."""
    rng = env.rng
    name, apb, access = case
    for kind, addr in (apb, access):
        if addr == CMD_DROPPED:
            # a command ended by EEP leaves the counter at a value the clear must remove
            env.send(SOURCE, command([REPLY_PORT], OP_READ, IRQ_STATUS, end=EEP))
        elif kind == "write" or rng.random() < 0.5:
            await env.write(addr, random_value(rng, addr))
    await env.drain(quiet=16)


async def trial(env, watch, case, offset):
    """One command and, unless offset is None, one APB transfer whose setup phase is `offset` cycles after its EOP."""
    rng = env.rng
    name, apb, access = case
    await prepare(env, case)

    kind, addr = access
    if kind == "write":
        chars = command([REPLY_PORT], OP_WRITE, addr, random_value(rng, addr))
    else:
        chars = command([REPLY_PORT], OP_READ, addr)
    apb_value = random_value(rng, apb[1])

    snapshot = copy.deepcopy(env.model)
    if offset is None:
        model = copy.deepcopy(snapshot)
        predictions = {"command only": (model, model.rx_packet(SOURCE, chars), None)}
    else:
        predictions = {order: predict(snapshot, apb, apb_value, chars, order == "apb first")
                       for order in ("apb first", "command first")}

    replies = {}
    for _, packets, _ in predictions.values():
        assert len(packets) == 1, f"{name}: the model predicts {packets} for one command"
        replies[(tuple(packets[0].chars), packets[0].ports)] = packets[0]
    for packet in replies.values():
        env.board.expect(packet, may_vanish=True)

    # APB REQUEST
    # The request is placed once the header is in, relative to the EOP that follows it
    # with no gap, so the access cycle is fixed by the timing driven here.
    transfers = len(watch.transfers)
    records = len(env.tx_log[REPLY_PORT])
    item = env.send(SOURCE, chars, delay=LEAD, expect=False)
    planned = {}

    def request():
        kind, addr = apb
        error, _ = predictions["apb first"][2]
        if kind == "write":
            env.apb.write_nowait(addr, apb_value, error_expected=bool(error))
        else:
            env.apb.read_nowait(addr, error_expected=bool(error))

    def arm():
        if item.start_cycle is None:
            env.bank.at(env.cycle + 1, arm)
            return
        planned["eop"] = item.start_cycle + len(chars) - 1
        if offset is not None:
            env.bank.at(planned["eop"] + offset - SETUP_LEAD, request)

    env.bank.at(env.cycle + 1, arm)
    await env.until(lambda: item.end_cycle is not None and len(env.tx_log[REPLY_PORT]) > records,
                    step=1, limit=400)
    if offset is not None:
        await env.until(lambda: len(watch.transfers) > transfers and watch.last().done is not None,
                        step=1, limit=400)
    await env.apb.wait()
    await env.drain(quiet=16)
    env.apb.queue_rx.clear()
    eop = planned["eop"]
    assert item.end_cycle == eop, f"{name}: the command's EOP came in cycle {item.end_cycle}, not {eop}"

    # OBSERVATIONS
    new = env.tx_log[REPLY_PORT][records:]
    assert len(new) == 1, f"{name} at {offset}: {len(new)} replies on port {REPLY_PORT}: {new}"
    reply = new[0]
    latency = reply.first_valid - eop
    seen_apb = watch.since(transfers)
    if offset is None:
        assert not seen_apb, seen_apb
        waits = None
    else:
        assert len(seen_apb) == 1 and seen_apb[0].done is not None, seen_apb
        transfer = seen_apb[0]
        assert transfer.setup - eop == offset, f"{name}: APB setup in cycle {transfer.setup}, EOP in {eop}"
        waits = transfer.waits

    final = {}
    for _, addr in (apb, access):
        final[addr] = int.from_bytes(await env.apb.read(addr), "little")

    orders = set()
    for order, (model, packets, apb_result) in predictions.items():
        if packets[0].chars != reply.chars:
            continue
        if any(model.reg_read(addr)[0] != value for addr, value in final.items()):
            continue
        if apb_result is not None:
            error, data = apb_result
            if transfer.error != bool(error) or (data is not None and transfer.data != data):
                continue
        orders.add(order)
    assert orders, (f"{name}, APB {offset:+d} cycles after the EOP: no serial order explains "
                    f"reply {reply}, APB {seen_apb}, final values "
                    f"{ {hex(addr): hex(value) for addr, value in final.items()} }")

    chosen = "apb first" if "apb first" in orders else next(iter(orders))
    env.model = predictions[chosen][0]
    return Outcome(0 if offset is None else offset, orders if offset is not None else set(), latency, waits)


def analyse(case, baseline, outcomes):
    """Order and timing rules over one sweep; returns the offsets where the two met."""
    name, apb, access = case
    for outcome in outcomes:
        assert outcome.latency >= baseline.latency, (name, outcome, baseline)

    # the command waits for the APB access that took the register file from it
    met = [outcome for outcome in outcomes if outcome.latency > baseline.latency]
    assert met, (f"{name}: the command was never held back by the APB access across offsets "
                 f"{WINDOW.start} to {WINDOW.stop - 1}, so no same-cycle meeting was seen: {outcomes}")

    # A register access waits only in the cycle of an APB setup phase, so between two
    # registers the meeting is a single offset and costs the command a single cycle.
    if not is_table(apb[1]) and not is_table(access[1]):
        assert len(met) == 1 and met[0].latency == baseline.latency + 1, \
            (f"{name}: the command was held back at {len(met)} offsets or by more than one cycle", met, baseline)

    if is_table(apb[1]):
        limit = baseline.waits + TABLE_WAIT_LIMIT
        assert all(outcome.waits <= limit for outcome in outcomes), (name, limit, outcomes)
    else:
        assert all(outcome.waits == 0 for outcome in outcomes), (f"{name}: APB register access "
                                                                  f"with wait states", outcomes)

    decided = [outcome for outcome in outcomes if len(outcome.orders) == 1]
    if decided:
        sequence = [next(iter(outcome.orders)) for outcome in decided]
        switches = sum(1 for first, second in zip(sequence, sequence[1:]) if first != second)
        assert sequence[0] == "apb first" and sequence[-1] == "command first" and switches == 1, \
            (name, outcomes)
        for outcome in met:
            assert outcome.orders == {"apb first"}, (f"{name}: where the two met the command went "
                                                     f"first", outcome)

        # An APB setup phase in the cycle of the command's own access holds it back and goes
        # first, and one cycle later the command goes first. An APB read whose access phase
        # meets the command's write still returns the value of its setup phase.
        latest = max(outcome.offset for outcome in met)
        switch = next(outcome.offset for outcome in decided if outcome.orders == {"command first"})
        assert switch == latest + 1, (f"{name}: the order changes at {switch:+d}, the last meeting "
                                      f"is at {latest:+d}", outcomes)
    return [outcome.offset for outcome in met]


@cocotb.test()
async def test_apb_and_command_race(dut):
    """An APB access and a command meet at the register file: serial outcome, APB first on a tie."""
    env = Env(dut, seed=1301, watchdog=80_000, **build_options())
    await env.start()
    await check_build(env)
    watch = ApbWatch(env, idle_ready=True)
    await env.write(SCRUB_PERIOD, 0)
    await env.drain(quiet=16)

    meetings = {}
    for case in CASES:
        name, apb, access = case

        # baselines, reply latency with nothing else going on
        baseline = await trial(env, watch, case, None)
        if is_table(apb[1]):
            before = len(watch.transfers)
            await env.read(apb[1])
            baseline.waits = watch.transfers[before].waits
        else:
            baseline.waits = 0

        outcomes = [await trial(env, watch, case, offset) for offset in WINDOW]
        meetings[name] = analyse(case, baseline, outcomes)
        env.log.info("%s: reply %d cycles after the EOP alone, APB %d waits alone", name,
                     baseline.latency, baseline.waits)
        env.log.info("%s: %s", name, outcomes)
        env.log.info("%s: the command was held back with APB at %s cycles after its EOP", name, meetings[name])

    stats = await env.finish()
    env.log.info("meetings per case %s, scoreboard %s", meetings, stats)
    assert stats["exact"] == len(CASES) * (len(WINDOW) + 1), stats
    await env.check_registers([CMD_DROPPED, IRQ_STATUS, SCRUB_PERIOD, IRQ_ENABLE])


# every register, with values that keep the router usable
def safe_value(rng, addr):
    value = rng.getrandbits(32)
    if addr == PORT_ENABLE:
        return value | 0x1FE  # ports 1 to 8 carry the commands and replies
    if addr == TIMEOUT_PRESCALE:
        return rng.randrange(64, 0x10000)
    if addr == TIMEOUT_LIMIT:
        return rng.choice([0, rng.randrange(4, 16)])
    return value


@cocotb.test()
async def test_both_front_ends(dut):
    """Every register and a spread of table entries, written and read through APB and commands."""
    env = Env(dut, seed=1302, watchdog=120_000, **build_options())
    await env.start()
    await check_build(env)
    rng = env.rng
    addresses = [*sorted(REGISTERS), *(table_address(header) for header in (32, 33, 100, 177, 254, 255))]

    replies = 0
    for addr in addresses:
        for step in ("apb write, command read", "command write, apb read", "command write, command read",
                     "apb write, apb read"):
            source = rng.randint(1, 8)
            reply = [rng.randint(1, 8), *(rng.randrange(256) for _ in range(rng.randint(0, 3)))]
            value = safe_value(rng, addr)
            if step.startswith("apb write"):
                await env.write(addr, value, strb=rng.choice([0xF, 0xF, rng.randrange(16)]))
            else:
                env.send(source, command(reply, OP_WRITE, addr, value))
                replies += 1
                await env.drain(quiet=16)
            if step.endswith("command read"):
                env.send(source, command(reply, OP_READ, addr))
                replies += 1
                await env.drain(quiet=16)
            else:
                await env.read(addr)

    # link state through both front ends
    env.drop_link(11, err=False, down=200)
    await env.cycles(8)
    env.send(4, command([5], OP_READ, LINK_STATUS))
    await env.read(LINK_STATUS)
    replies += 1

    stats = await env.finish()
    env.log.info("%d addresses, %d command replies, %d APB accesses, scoreboard %s",
                 len(addresses), replies, env.apb.tx_id, stats)
    assert stats["exact"] == env.board.stats["expected"] == replies, stats
    await env.check_registers(sorted(REGISTERS))
    await env.check_irq()
