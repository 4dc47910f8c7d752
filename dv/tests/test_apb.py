import cocotb
from cocotb.triggers import RisingEdge, Timer

from apb_watch import ApbWatch
from builds import build_options, check_build
from env import Env
from model.wwk_model import PORT_ENABLE, REGISTERS, TABLE_BASE, TABLE_END, TIMEOUT_LIMIT, TIMEOUT_PRESCALE
from traffic import EOP, LINKS, entry_value, payload, table_address

UNMAPPED = [0x050, 0x100, 0x3FC, table_address(255) + 4, 0x7FC, 0xFFC]
UNALIGNED = [0x001, 0x006, 0x04E, 0x403]
TABLE_WAIT_LIMIT = 16  # table answer bound under lookup load, on top of the RAM pipeline
STEP_PS = 200          # spacing of the samples inside one 2500 ps cycle
STEPS = 11
APB_INPUTS = ("psel", "penable", "pwrite", "pprot", "paddr", "pwdata", "pstrb")


def is_table(addr):
    return TABLE_BASE <= addr < TABLE_END


def register_value(rng, addr):
    """Random write data that keeps the router quiet: slow timeout, every port enabled."""
    value = rng.getrandbits(32)
    if addr == PORT_ENABLE:
        return value | 0x1FFFE
    if addr == TIMEOUT_PRESCALE:
        return rng.randrange(1000, 0x10000)
    if addr == TIMEOUT_LIMIT:
        return rng.choice([0, rng.randrange(8, 16)])
    return value


def random_access(rng, addresses, table_ratio=0.0):
    """One access as (write, address, data, strobe)."""
    if rng.random() < table_ratio:
        addr = table_address(rng.randint(32, 255))
        if rng.random() < 0.5:
            return False, addr, 0, 0xF
        return True, addr, rng.getrandbits(32), 0xF if rng.random() < 0.8 else rng.randrange(15)
    addr = rng.choice(addresses)
    if rng.random() < 0.5:
        return False, addr, 0, 0xF
    return True, addr, register_value(rng, addr & ~3), rng.choice([0xF, 0xF, rng.randrange(16)])


async def run_batch(env, watch, accesses):
    """Queue `accesses` at once, so the host runs them with no idle cycle, and check each against the model."""
    start = len(watch.transfers)
    expected = []
    for write, addr, data, strobe in accesses:
        if write:
            error = env.model.reg_write(addr, data, strobe)
            env.apb.write_nowait(addr, data, strb=strobe, error_expected=bool(error))
            expected.append((True, addr, data, bool(error)))
        else:
            want, error = env.model.reg_read(addr)
            env.apb.read_nowait(addr, error_expected=bool(error))
            expected.append((False, addr, want, bool(error)))
    await env.apb.wait()
    await env.until(lambda: len(watch.transfers) >= start + len(accesses) and watch.last().done is not None,
                    step=1, limit=400 * len(accesses))
    env.apb.queue_rx.clear()

    seen = watch.transfers[start:]
    assert len(seen) == len(accesses), seen
    for (write, addr, data, error), transfer in zip(expected, seen):
        assert (transfer.write, transfer.addr) == (write, addr), (f"APB transfer {transfer}, "
                                                                  f"expected {'write' if write else 'read'} {addr:#05x}")
        assert transfer.error == error, f"{transfer}: PSLVERR {int(transfer.error)}, the model has {int(error)}"
        if not write:
            assert transfer.data == data, f"{transfer}: read {transfer.data:#010x}, the model has {data:#010x}"
    for previous, transfer in zip(seen, seen[1:]):
        assert transfer.setup == previous.done + 1, f"idle cycle between {previous} and {transfer}"
    return seen


async def table_pipeline(env, watch):
    """Wait states of a table read with the table idle."""
    await env.read(table_address(41))
    before = len(watch.transfers)
    await env.read(table_address(40))
    return watch.transfers[before].waits


@cocotb.test()
async def test_back_to_back(dut):
    """Register reads and writes with no idle cycle between them, each with no wait state and the model's data."""
    env = Env(dut, seed=1501, watchdog=60_000, **build_options())
    await env.start()
    await check_build(env)
    rng = env.rng
    watch = ApbWatch(env, idle_ready=True)
    registers = sorted(REGISTERS)

    # REGISTERS ONLY
    transfers = []
    for _ in range(50):
        batch = []
        while len(batch) < rng.randint(2, 10):
            access = random_access(rng, registers)
            batch.append(access)
            if access[0] and rng.random() < 0.5:
                batch.append((False, access[1], 0, 0xF))  # read back in the next cycle
        transfers += await run_batch(env, watch, batch)
        await env.cycles(rng.randint(0, 3))
    slow = [transfer for transfer in transfers if transfer.waits]
    assert not slow, f"register transfers with wait states: {slow[:4]}"

    # UNMAPPED AND UNALIGNED ADDRESSES AMONG THEM
    mixed = []
    for _ in range(20):
        batch = [random_access(rng, registers + UNMAPPED + UNALIGNED) for _ in range(rng.randint(2, 8))]
        mixed += await run_batch(env, watch, batch)
    errors = sum(transfer.error for transfer in mixed)
    slow = [transfer for transfer in mixed if transfer.waits and not is_table(transfer.addr)]
    assert not slow, f"register or unmapped transfers with wait states: {slow[:4]}"

    # TABLE WINDOW AMONG THEM
    # A table write without all four strobes answers PSLVERR at once, the others wait for the table.
    table = []
    refused = 0
    for _ in range(15):
        batch = [random_access(rng, registers, table_ratio=0.5) for _ in range(rng.randint(2, 8))]
        seen = await run_batch(env, watch, batch)
        table += seen
        for (write, addr, _, strobe), transfer in zip(batch, seen):
            if write and is_table(addr) and strobe != 0xF:
                assert transfer.waits == 0, f"table write with PSTRB {strobe:#x} waited: {transfer}"
                refused += 1
    pipeline = await table_pipeline(env, watch)
    for transfer in table:
        if is_table(transfer.addr):
            assert transfer.waits <= pipeline + TABLE_WAIT_LIMIT, (pipeline, transfer)
        else:
            assert transfer.waits == 0, transfer

    await env.write(PORT_ENABLE, 0x1FFFF)
    await env.check_registers(registers)
    await env.check_irq()
    env.log.info("%d register transfers back to back with no wait state, %d with unmapped addresses (%d PSLVERR), "
                 "%d with table accesses (%d refused for their strobes); PREADY low in %d cycles outside access "
                 "phases", len(transfers), len(mixed), errors, len(table), refused, watch.idle_cycles)
    assert len(transfers) > 200 and errors > 10 and refused > 2, (len(transfers), errors, refused)
    stats = await env.finish()
    assert not stats.get("observed"), stats


@cocotb.test()
async def test_table_window_under_load(dut):
    """Table-window reads and writes while every input keeps the table busy with lookups."""
    env = Env(dut, seed=1502, watchdog=120_000, **build_options())
    await env.start()
    await check_build(env)
    rng = env.rng
    watch = ApbWatch(env, idle_ready=True)
    pipeline = await table_pipeline(env, watch)

    # lookups come from short logical packets on every input, written entries are never looked up
    looked_up = rng.sample(range(32, 255), 8)
    written = [header for header in rng.sample(range(32, 256), 40) if header not in looked_up]
    for header in looked_up:
        await env.set_entry(header, rng.sample(list(LINKS), rng.randint(1, 2)), delete=True, high=rng.random() < 0.3)
    sequence = {port: 0 for port in LINKS}

    def top_up():
        for port in LINKS:
            while len(env.codec(port).queue) < 3:
                sequence[port] += 1
                env.send(port, [rng.choice(looked_up), port, sequence[port] & 0xFF, *payload(rng, 0, 4), EOP])

    top_up()
    await env.cycles(40)
    transfers = []
    for _ in range(60):
        top_up()
        batch = []
        for _ in range(rng.randint(1, 4)):
            if rng.random() < 0.4:
                batch.append((False, table_address(rng.choice(looked_up)), 0, 0xF))
            else:
                header = rng.choice(written)
                batch.append((True, table_address(header), entry_value(rng.sample(list(LINKS), 3)), 0xF))
                batch.append((False, table_address(header), 0, 0xF))
        transfers += await run_batch(env, watch, batch)
        await env.cycles(rng.randint(0, 8))

    stats = await env.finish()
    waits = sorted(transfer.waits for transfer in transfers)
    env.log.info("table idle: %d wait states; under load %d table transfers, wait states from %d to %d, "
                 "median %d; %d packets routed by lookups", pipeline, len(transfers), waits[0], waits[-1],
                 waits[len(waits) // 2], stats["exact"])
    assert stats["exact"] == env.board.stats["expected"] > 500, stats
    assert waits[-1] <= pipeline + TABLE_WAIT_LIMIT, (pipeline, [t for t in transfers if t.waits > pipeline + 16])
    assert waits[-1] > 0, "no table-window access waited"
    for header in looked_up + written:
        await env.read(table_address(header))


class DirectApb:
    """Drives the APB pins itself, so that inputs can change inside a cycle while the host is idle."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.rng = env.rng
        self.samples = 0

    def drive(self, **values):
        for name in APB_INPUTS:
            getattr(self.dut, f"apb_{name}").value = values.get(name, 0)

    def junk(self):
        rng = self.rng
        addr = rng.getrandbits(12)
        self.drive(psel=rng.getrandbits(1), penable=rng.getrandbits(1), pwrite=rng.getrandbits(1),
                   pprot=rng.getrandbits(3), paddr=addr, pwdata=rng.getrandbits(32), pstrb=rng.getrandbits(4))
        return addr

    def response(self):
        values = []
        for name in ("pready", "prdata", "pslverr"):
            text = str(getattr(self.dut, f"apb_{name}").value)
            try:
                values.append(int(text, 2))
            except ValueError:
                raise AssertionError(f"cycle {self.env.cycle}: apb_{name} is unknown ({text})") from None
        return tuple(values)

    async def cycle(self, label, **held):
        """One clock cycle whose inputs change at random and return to `held` before the edge.

        Returns the response, which must not move inside the cycle.
        """
        seen = []
        driven = None
        for _ in range(STEPS):
            await Timer(STEP_PS, unit="ps")
            if driven is not None and int(self.dut.apb_paddr.value) != driven:
                raise AssertionError(f"cycle {self.env.cycle}: apb_paddr did not take the value driven into it")
            seen.append(self.response())
            driven = self.junk()
        self.drive(**held)
        await Timer(STEP_PS, unit="ps")
        seen.append(self.response())
        self.samples += len(seen)
        if len(set(seen)) != 1:
            moved = sorted(set(seen))
            raise AssertionError(f"cycle {self.env.cycle}: the APB response moved inside {label} while the "
                                 f"APB inputs changed, (pready, prdata, pslverr) took {moved}")
        await RisingEdge(self.dut.clk)
        return seen[0]

    async def idle(self):
        pready, _, _ = await self.cycle("an idle cycle")
        assert not pready, f"cycle {self.env.cycle}: PREADY high in an idle cycle"

    async def transfer(self, write, addr, data=0, strobe=0xF, limit=400):
        held = {"psel": 1, "pwrite": int(write), "paddr": addr, "pwdata": data if write else 0, "pstrb": strobe}
        pready, _, _ = await self.cycle("a setup phase", **held)
        assert not pready, f"cycle {self.env.cycle}: PREADY high in a setup phase"
        for waits in range(limit):
            pready, prdata, pslverr = await self.cycle("an access phase", penable=1, **held)
            if pready:
                self.drive()
                return prdata, bool(pslverr), waits
        raise AssertionError(f"APB access to {addr:#05x} not done after {limit} cycles")


@cocotb.test()
async def test_response_from_flops(dut):
    """APB inputs changing inside idle, setup and access cycles never move PREADY, PRDATA or PSLVERR in that cycle."""
    env = Env(dut, seed=1503, watchdog=60_000, **build_options())
    await env.start()
    await check_build(env)
    rng = env.rng
    await env.read(table_address(40))  # the table has cleared
    await env.apb.wait()
    await env.cycles(2)
    await RisingEdge(dut.clk)
    apb = DirectApb(env)
    registers = sorted(REGISTERS)

    counts = {"read": 0, "write": 0, "error": 0, "table": 0}
    for _ in range(160):
        for _ in range(rng.randint(0, 2)):
            await apb.idle()
        write, addr, data, strobe = random_access(rng, registers + UNMAPPED + UNALIGNED, table_ratio=0.2)
        if write:
            error = env.model.reg_write(addr, data, strobe)
            want = None
        else:
            want, error = env.model.reg_read(addr)
        prdata, pslverr, waits = await apb.transfer(write, addr, data, strobe)
        kind = "write" if write else "read"
        assert pslverr == bool(error), f"{kind} of {addr:#05x}: PSLVERR {int(pslverr)}, the model has {int(error)}"
        if not write:
            assert prdata == want, f"read of {addr:#05x} gave {prdata:#010x}, the model has {want:#010x}"
        if not is_table(addr) or (write and strobe != 0xF):
            assert waits == 0, f"{kind} of {addr:#05x} took {waits} wait states"
        counts[kind] += 1
        counts["error"] += bool(error)
        counts["table"] += is_table(addr)
    await apb.idle()
    apb.drive()

    await env.write(PORT_ENABLE, 0x1FFFF)
    await env.check_registers(registers)
    await env.check_irq()
    env.log.info("%s transfers driven with the APB inputs changing inside every cycle, %d samples of the "
                 "response", counts, apb.samples)
    assert counts["error"] > 10 and counts["table"] > 10, counts
    stats = await env.finish()
    assert not stats.get("observed"), stats
