import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import HierarchyArrayObject, HierarchyObject
from cocotb.triggers import FallingEdge, ReadOnly, Timer
from cocotb.types import Logic

from table_model import (
    CLEAR_START_LIMIT,
    DATA_BITS,
    FIRST_LOGICAL,
    LOOKUP_WORDS,
    PORTS,
    READY_LIMIT,
    WAIT_LIMIT,
    WORD_BITS,
    WORDS,
    ConfigRequest,
    Cycle,
    TableModel,
    Violation,
    entry_text,
    popcount,
)

SEED = int(os.environ.get("TABLE_SEED", "1"))
HISTORY = int(os.environ.get("TABLE_HISTORY", "24"))  # cycles printed when a check fails
LENGTH = float(os.environ.get("TABLE_LENGTH", "1"))
ENTRY_MASK = (1 << DATA_BITS) - 1
INDEX_BITS = 8
LAST_HEADER = FIRST_LOGICAL + LOOKUP_WORDS - 1


def rng_for(name):
    return random.Random(f"{SEED}:{name}")


def random_entry(rng):
    return rng.getrandbits(DATA_BITS)


def scaled(cycles):
    return max(1, int(cycles * LENGTH))


# RAM ACCESS
def find_ram(handle, depth=0):
    """The RAM wrapper holding the behavioral array, found by walking the hierarchy."""
    for child in handle:
        if child._name == "memory":
            return handle, child
        if depth < 8 and isinstance(child, (HierarchyObject, HierarchyArrayObject)):
            found = find_ram(child, depth + 1)
            if found is not None:
                return found
    return None


def known(value):
    """Integer of a resolved value, one bit or many; None when it holds X or Z."""
    if not value.is_resolvable:
        return None
    return int(value) if isinstance(value, Logic) else value.to_unsigned()


def low_bits(value, width, what):
    text = str(value)[-width:]
    if any(bit not in "01" for bit in text):
        raise Violation(f"{what} is not a known value ({value})")
    return int(text, 2)


# LOOKUP AND CONFIGURATION AGENTS
class Port:
    def __init__(self):
        self.state = "idle"
        self.header = 0
        self.since = None
        self.grant = None


class Bench:
    def __init__(self, dut, watchdog):
        self.dut = dut
        self.watchdog = watchdog
        self.log = dut._log
        found = find_ram(dut)
        if found is None:
            raise Violation("no RAM array named memory below the harness")
        self.ram, self.memory = found
        for signal in ("ce_i", "we_i", "addr_i", "wdata_i"):
            if not hasattr(self.ram, signal):
                raise Violation(f"RAM wrapper {self.ram._path} has no port {signal}")
        if len(self.memory) < WORDS:
            raise Violation(f"RAM array holds {len(self.memory)} words, the table has {WORDS}")
        self.width = len(self.memory[0])
        if self.width < WORD_BITS:
            raise Violation(f"RAM words are {self.width} bits wide, the table word has {WORD_BITS}")
        self.model = TableModel()
        self.cycle = -1
        self.total = 0
        self.in_reset = True
        self.ports = [Port() for _ in range(PORTS)]
        self.config_queue = []
        self.config = None
        self.config_start = None
        self.config_hold = 0
        self.config_results = []
        self.completed = []
        self.flips = []
        self.scrub_period = 0
        self.previous_write = None
        self.seen = None
        self.pokes = []
        self.history = deque(maxlen=HISTORY)
        self.late_logged = False

    # STIMULUS
    def lookup(self, port, header):
        assert FIRST_LOGICAL <= header <= LAST_HEADER, f"header {header} out of range"
        agent = self.ports[port]
        if agent.state != "idle":
            return False
        agent.state = "request"
        agent.header = header
        agent.since = self.cycle + 1
        return True

    def idle_ports(self):
        return [p for p in range(PORTS) if self.ports[p].state == "idle"]

    def submit(self, write, index, entry=0, flip=0):
        self.config_queue.append(ConfigRequest(bool(write), index, entry if write else 0,
                                               flip if write else 0))

    def flip(self, index, bits):
        self.flips.append((index, bits))

    def drive(self):
        d = self.dut
        d.rst_ni.value = 0 if self.in_reset else 1
        valid = 0
        headers = 0
        for port, agent in enumerate(self.ports):
            if agent.state == "request":
                valid |= 1 << port
            headers |= agent.header << (8 * port)
        d.lookup_valid_i.value = valid
        d.lookup_header_i.value = headers

        if self.config is None and self.config_hold == 0 and self.config_queue and not self.in_reset:
            self.config = self.config_queue.pop(0)
            self.config_start = self.cycle + 1
        self.config_hold = max(0, self.config_hold - 1)
        request = self.config
        d.cfg_valid_i.value = 1 if request is not None else 0
        d.cfg_write_i.value = int(request.write) if request is not None else 0
        d.cfg_index_i.value = request.index if request is not None else 0
        d.cfg_entry_i.value = request.entry if request is not None else 0
        d.cfg_flip_i.value = request.flip if request is not None else 0
        d.scrub_period_i.value = self.scrub_period

        for index, value in self.pokes:
            self.memory[index].value = value
        self.pokes = []

        # Deposits land after this phase, so flips of one word are merged into one write.
        merged = {}
        deferred = []
        for index, bits in self.flips:
            # A word the RAM read last cycle may still be on its way out, so its flip waits.
            if self.in_reset or not self.model.clear_done or self.model.last_access == index:
                deferred.append((index, bits))
            else:
                merged[index] = merged.get(index, 0) ^ bits
        applied = []
        for index, bits in merged.items():
            handle = self.memory[index]
            value = handle.value
            upper = str(value)[:-WORD_BITS]
            upper = int(upper, 2) if upper and all(b in "01" for b in upper) else 0
            word = low_bits(value, WORD_BITS, f"memory[{index}]")
            handle.value = (upper << WORD_BITS) | (word ^ bits)
            applied.append((index, bits))
        self.flips = deferred
        return valid, tuple(agent.header for agent in self.ports), request, tuple(applied)

    # OBSERVATION
    def bit(self, handle, name):
        value = known(handle.value)
        if value is None:
            raise Violation(f"cycle {self.model.cycle + 1}: {name} is not a known value ({handle.value})")
        return value

    def sample(self, seen):
        d = self.dut
        if self.in_reset:
            quiet = [d.lookup_gnt_o, d.rsp_valid_o, d.cfg_rsp_valid_o, d.ready_o, d.ecc_corrected_o,
                     d.ecc_uncorrectable_o]
            for handle in quiet:
                value = handle.value
                if known(value) != 0:
                    raise Violation(f"cycle {self.model.cycle + 1}: {handle._name} is {value} in reset")
            return seen
        seen.grant = self.bit(d.lookup_gnt_o, "lookup_gnt_o")
        if self.bit(d.rsp_valid_o, "rsp_valid_o"):
            seen.response = (
                self.bit(d.rsp_port_o, "rsp_port_o"),
                known(d.rsp_entry_o.value),
                self.bit(d.rsp_uncorrectable_o, "rsp_uncorrectable_o"),
            )
        if self.bit(d.cfg_rsp_valid_o, "cfg_rsp_valid_o"):
            seen.config_response = (
                known(d.cfg_rsp_entry_o.value),
                self.bit(d.cfg_rsp_uncorrectable_o, "cfg_rsp_uncorrectable_o"),
            )
        seen.ready = bool(self.bit(d.ready_o, "ready_o"))
        seen.corrected = bool(self.bit(d.ecc_corrected_o, "ecc_corrected_o"))
        seen.uncorrectable = bool(self.bit(d.ecc_uncorrectable_o, "ecc_uncorrectable_o"))
        if seen.corrected or seen.uncorrectable:
            seen.ecc_index = self.bit(d.ecc_index_o, "ecc_index_o")
        seen.tmr_err = self.bit(d.tmr_err_o, "tmr_err_o")
        if self.bit(d.parity_err_o, "parity_err_o"):
            raise Violation(f"cycle {self.model.cycle + 1}: parity_err_o with no counter upset")
        if self.bit(self.ram.ce_i, "RAM ce_i"):
            write = bool(self.bit(self.ram.we_i, "RAM we_i"))
            address = self.bit(self.ram.addr_i, "RAM addr_i")
            data = low_bits(self.ram.wdata_i.value, WORD_BITS, "RAM wdata_i") if write else None
            seen.ram = (write, address, data)
        return seen

    def trace(self, seen):
        parts = [f"{self.model.cycle + 1:6}"]
        if seen.reset:
            return parts[0] + " reset"
        parts.append(f"req {seen.lookup_valid:05x} gnt {seen.grant:05x}")
        if seen.config is not None:
            parts.append(f"cfg {'W' if seen.config.write else 'R'}{seen.config.index}")
        if seen.ram is not None:
            parts.append(f"ram {'W' if seen.ram[0] else 'R'}{seen.ram[1]}")
        if seen.response is not None:
            parts.append(f"rsp {seen.response}")
        if seen.config_response is not None:
            parts.append(f"cfg_rsp {seen.config_response}")
        if seen.corrected or seen.uncorrectable:
            parts.append(f"ecc {'C' if seen.corrected else 'U'}{seen.ecc_index}")
        if seen.flips:
            parts.append(f"flip {seen.flips}")
        if not seen.ready:
            parts.append("not ready")
        return " ".join(parts)

    def memory_word(self, index):
        return low_bits(self.memory[index].value, WORD_BITS, f"memory[{index}]")

    # CLOCK
    async def step(self):
        await FallingEdge(self.dut.clk_i)
        valid, headers, request, flips = self.drive()
        await ReadOnly()
        self.cycle += 1
        self.total += 1
        if self.total > self.watchdog:
            raise Violation(f"cycle watchdog: {self.watchdog} cycles passed")
        seen = Cycle(self.in_reset, valid, headers, request, self.scrub_period, flips)
        try:
            self.sample(seen)
            self.history.append(self.trace(seen))
            self.model.observe(seen)
        except Violation:
            for line in self.history:
                self.log.info(line)
            raise
        self.seen = seen
        if len(self.model.late) == 1 and not self.late_logged:
            self.late_logged = True
            self.log.warning(self.model.late[0])
            for line in self.history:
                self.log.info(line)

        # The RAM holds what was written last cycle unless it is written again now.
        written = self.previous_write
        if written is not None and not (seen.ram is not None and seen.ram[0] and seen.ram[1] == written):
            expected = self.model.words[written].raw
            stored = self.memory_word(written)
            if stored != expected:
                raise Violation(f"cycle {self.model.cycle}: memory[{written}] holds {stored:#09x} after the "
                                f"write of {expected:#09x}")
        self.previous_write = seen.ram[1] if seen.ram is not None and seen.ram[0] else None
        self.react(seen)
        return seen

    def react(self, seen):
        if seen.reset:
            return
        for port in range(PORTS):
            agent = self.ports[port]
            if seen.grant >> port & 1:
                agent.state = "flight"
                agent.grant = self.cycle
        if seen.response is not None:
            port, entry, uncorrectable = seen.response
            agent = self.ports[port]
            self.completed.append(dict(port=port, header=agent.header, request=agent.since,
                                       grant=agent.grant, response=self.cycle, entry=entry,
                                       uncorrectable=uncorrectable))
            agent.state = "idle"
        if seen.config_response is not None:
            entry, uncorrectable = seen.config_response
            self.config_results.append(dict(request=self.config, start=self.config_start,
                                            access=self.model.config.access, response=self.cycle,
                                            entry=entry, uncorrectable=uncorrectable))
            self.config = None
            self.config_hold = 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await self.step()
        if not condition():
            raise Violation(f"cycle {self.cycle}: {what} not within {limit} cycles")

    def busy(self):
        lookups = any(agent.state != "idle" for agent in self.ports)
        return lookups or self.config is not None or bool(self.config_queue)

    async def drain(self, limit=400):
        await self.until(lambda: not self.busy(), limit, "lookups and configuration accesses done")
        await self.run(PORTS)

    # RESET
    async def start(self, scrub_period=0):
        for handle in (self.dut.rst_ni, self.dut.lookup_valid_i, self.dut.lookup_header_i, self.dut.cfg_valid_i,
                       self.dut.cfg_write_i, self.dut.cfg_index_i, self.dut.cfg_entry_i,
                       self.dut.cfg_flip_i, self.dut.scrub_period_i):
            handle.value = 0
        cocotb.start_soon(Clock(self.dut.clk_i, 10, unit="ns").start())
        self.scrub_period = scrub_period
        await self.reset()

    async def reset(self, cycles=3, wait_ready=True, during=None):
        self.in_reset = True
        self.previous_write = None
        for agent in self.ports:
            agent.state = "idle"
        self.config = None
        self.config_queue = []
        self.config_hold = 0
        self.flips = []
        for _ in range(cycles):
            await self.step()
            if during is not None:
                during()
        self.in_reset = False
        self.release = self.cycle + 1
        if wait_ready:
            await self.wait_ready()

    async def wait_ready(self):
        limit = CLEAR_START_LIMIT + WORDS + READY_LIMIT + 2
        await self.until(lambda: self.model.ready, limit, "ready_o after the clear")

    # HIGHER LEVEL
    async def write(self, index, entry, flip=0):
        self.submit(True, index, entry, flip)
        await self.drain()

    async def read(self, index):
        self.submit(False, index)
        await self.drain()
        return self.config_results[-1]

    async def lookup_once(self, port, header):
        while not self.lookup(port, header):
            await self.step()
        await self.until(lambda: self.ports[port].state == "idle", 200, f"lookup of port {port}")
        return self.completed[-1]

    def check_memory(self):
        for index, word in enumerate(self.model.words):
            if word is None:
                continue
            stored = self.memory_word(index)
            if stored != word.raw:
                raise Violation(f"memory[{index}] holds {stored:#09x}, the model expects {word.raw:#09x} "
                                f"({entry_text(word.entry)}, flipped {word.noise:#x})")

    async def finish(self):
        await self.drain()
        await self.until(lambda: all(wb.optional for wb in self.model.writebacks), 100, "scrub write-backs done")
        self.scrub_period = 0
        await self.run(WAIT_LIMIT + 8)
        shown = {}
        for text in self.model.late:
            kind = "".join(c for c in text.split(": ", 1)[1] if not c.isdigit())
            shown[kind] = shown.get(kind, 0) + 1
            if shown[kind] <= 5:
                self.log.warning(text)
        self.model.settle_check()
        self.check_memory()
        stats = ", ".join(f"{name} {value}" for name, value in sorted(self.model.stats.items()))
        self.log.info(f"{self.total} cycles: {stats}")


def flip_mask(rng, count):
    return sum(1 << bit for bit in rng.sample(range(WORD_BITS), count))


async def saturate(bench, rng, headers):
    """Keep every idle port asking for a lookup."""
    for port in bench.idle_ports():
        bench.lookup(port, rng.choice(headers))


# RESET AND CLEAR
@cocotb.test()
async def test_reset_clear(dut):
    rng = rng_for("reset_clear")
    bench = Bench(dut, watchdog=4000)
    await bench.start()

    # Words filled with noise during reset must all read as disabled entries afterwards.
    def fill():
        bench.pokes = [(index, rng.getrandbits(bench.width)) for index in range(WORDS)]

    await bench.write(5, 0x7FFFF)
    await bench.reset(during=fill, wait_ready=False)
    for port, header in ((0, 32), (5, 37), (16, LAST_HEADER)):
        bench.lookup(port, header)
    bench.submit(False, 5)
    await bench.wait_ready()
    clear_cycles = bench.model.ready_cycle - bench.release
    assert WORDS - 1 <= clear_cycles <= WORDS + CLEAR_START_LIMIT + READY_LIMIT, (
        f"ready_o {clear_cycles} cycles after reset")
    await bench.drain()
    for done in bench.completed[-3:]:
        assert done["entry"] == 0 and not done["uncorrectable"], f"lookup after the clear: {done}"
    assert bench.config_results[-1]["entry"] == 0, f"read after the clear: {bench.config_results[-1]}"
    clear_word = bench.model.clear_data
    for index in range(WORDS):
        assert bench.memory_word(index) == clear_word, f"memory[{index}] differs from the clear word"

    # A lookup held through the clear goes in the first ready cycle.
    await bench.reset(wait_ready=False)
    bench.lookup(9, 100)
    await bench.wait_ready()
    await bench.drain()
    assert bench.completed[-1]["grant"] == bench.model.ready_cycle, (
        f"lookup granted in cycle {bench.completed[-1]['grant']}, ready in {bench.model.ready_cycle}")

    # A configuration write held through the clear, then every word read back.
    await bench.reset(wait_ready=False)
    bench.submit(True, 77, 0x1ABCD)
    await bench.wait_ready()
    await bench.drain()
    assert bench.config_results[-1]["access"] == bench.model.ready_cycle, "write not in the first ready cycle"
    for index in range(LOOKUP_WORDS):
        port = index % PORTS
        while not bench.lookup(port, FIRST_LOGICAL + index):
            await bench.step()
        await bench.step()
    await bench.drain()
    for done in bench.completed[-LOOKUP_WORDS:]:
        expected = 0x1ABCD if done["header"] == FIRST_LOGICAL + 77 else 0
        assert done["entry"] == expected, f"after the clear: {done}"
    assert (await bench.read(WORDS - 1))["entry"] == 0
    await bench.finish()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    rng = rng_for("reset_mid_traffic")
    bench = Bench(dut, watchdog=12000)
    await bench.start(scrub_period=3)
    headers = list(range(FIRST_LOGICAL, FIRST_LOGICAL + 40))
    for trial in range(6):
        written = rng.sample(range(40), 12)
        for index in written:
            bench.submit(True, index, random_entry(rng) | 1)
        for index in rng.sample(range(40), 4):
            bench.flip(index, flip_mask(rng, 1))
        for _ in range(rng.randint(20, 200)):
            if trial % 2:
                await saturate(bench, rng, headers)
            if rng.random() < 0.1:
                bench.submit(rng.random() < 0.5, rng.randrange(40), random_entry(rng))
            await bench.step()
        # The requests stay up in the first cycle after reset, as the inputs would present them.
        await bench.reset(cycles=rng.randint(1, 3), wait_ready=False)
        for port in rng.sample(range(PORTS), 5):
            bench.lookup(port, rng.choice(headers))
        bench.submit(False, rng.choice(written))
        await bench.wait_ready()
        await bench.drain()
        for done in bench.completed[-5:]:
            assert done["entry"] == 0, f"entry survived the reset: {done}"
        assert bench.config_results[-1]["entry"] == 0, "entry survived the reset"
    await bench.finish()


# LOOKUPS
@cocotb.test()
async def test_lookup_pipeline(dut):
    rng = rng_for("lookup_pipeline")
    bench = Bench(dut, watchdog=8000)
    await bench.start()
    entries = {index: random_entry(rng) for index in range(LOOKUP_WORDS)}
    for index, entry in entries.items():
        bench.submit(True, index, entry)
    await bench.drain(limit=2000)
    for index in rng.sample(range(LOOKUP_WORDS), LOOKUP_WORDS):
        done = await bench.lookup_once(rng.randrange(PORTS), FIRST_LOGICAL + index)
        assert done["grant"] == done["request"], f"idle lookup waited: {done}"
        assert done["response"] == done["grant"] + 2, f"response timing: {done}"
        assert done["entry"] == entries[index], f"lookup of word {index}: {done}"
    await bench.finish()


@cocotb.test()
async def test_lookup_round_robin(dut):
    rng = rng_for("lookup_round_robin")
    bench = Bench(dut, watchdog=scaled(9000) + 1000)
    await bench.start()
    headers = [FIRST_LOGICAL + index for index in rng.sample(range(LOOKUP_WORDS), 30)]

    # Random subsets with random gaps
    rates = [rng.choice((0.05, 0.3, 0.9)) for _ in range(PORTS)]
    for _ in range(scaled(4000)):
        for port in bench.idle_ports():
            if rng.random() < rates[port]:
                bench.lookup(port, rng.choice(headers))
        await bench.step()
    await bench.drain()

    # The rule behind the model check, stated on the finished lookups: nobody passes twice.
    grants = sorted((done["grant"], done["port"]) for done in bench.completed)
    for done in bench.completed:
        passed = [port for cycle, port in grants if done["request"] <= cycle < done["grant"]]
        assert len(passed) <= PORTS - 1 and len(passed) == len(set(passed)), (
            f"port {done['port']} waited {done['grant'] - done['request']} cycles behind {passed}")

    # Every port asking all the time: grants must rotate through all 17.
    start = len(bench.completed)
    for _ in range(scaled(3000)):
        await saturate(bench, rng, headers)
        await bench.step()
    await bench.drain()
    order = [done["port"] for done in sorted(bench.completed[start:], key=lambda d: d["grant"])]
    for position in range(PORTS, len(order) - PORTS):
        window = order[position:position + PORTS]
        assert sorted(window) == list(range(PORTS)), f"grants {position} on are {window}"
    longest = max(done["grant"] - done["request"] for done in bench.completed)
    bench.log.info(f"longest lookup wait {longest} cycles")
    assert longest <= PORTS - 1, f"a lookup waited {longest} cycles with only lookups contending"
    await bench.finish()


# CONFIGURATION ACCESS
@cocotb.test()
async def test_config_access(dut):
    rng = rng_for("config_access")
    bench = Bench(dut, watchdog=scaled(6000) + 1000)
    await bench.start()
    reference = {index: 0 for index in range(WORDS)}
    for _ in range(scaled(800)):
        index = rng.choice((0, WORDS - 1, LOOKUP_WORDS - 1, rng.randrange(WORDS)))
        if rng.random() < 0.5:
            entry = rng.choice((0, ENTRY_MASK, random_entry(rng)))
            bench.submit(True, index, entry)
            reference[index] = entry
        else:
            bench.submit(False, index)
            await bench.until(lambda: not bench.config_queue and bench.config is None, 100, "read")
            result = bench.config_results[-1]
            assert result["entry"] == reference[index], (
                f"read of word {index}: {entry_text(result['entry'])}, wrote {entry_text(reference[index])}")
    await bench.drain()
    for result in bench.config_results:
        assert result["access"] == result["start"], f"idle configuration access waited: {result}"
        assert result["response"] - result["start"] <= 2, f"idle configuration access took long: {result}"
    await bench.finish()


@cocotb.test()
async def test_write_lookup_race(dut):
    rng = rng_for("write_lookup_race")
    bench = Bench(dut, watchdog=scaled(16000) + 2000)
    await bench.start()
    outcomes = {"old": 0, "new": 0}
    close = 0
    for trial in range(scaled(240)):
        index = rng.randrange(LOOKUP_WORDS)
        old = random_entry(rng)
        new = old ^ ENTRY_MASK  # every field differs, so a mix cannot pass for either
        await bench.write(index, old)
        loaded = trial % 3 == 0
        ports = rng.sample(range(PORTS), rng.randint(1, 3))
        offsets = {port: rng.randint(-3, 20 if loaded else 4) for port in ports}
        others = [port for port in range(PORTS) if port not in ports]
        background = [FIRST_LOGICAL + i for i in range(LOOKUP_WORDS) if i != index]
        first = len(bench.completed)
        lead = 3
        for when in range(lead + 24):
            for port, offset in offsets.items():
                if when == lead + offset:
                    bench.lookup(port, FIRST_LOGICAL + index)
            if when == lead:
                bench.submit(True, index, new)
            if loaded and when >= lead - 2:
                for port in others:
                    if bench.ports[port].state == "idle":
                        bench.lookup(port, rng.choice(background))
            await bench.step()
        await bench.drain()
        access = bench.config_results[-1]["access"]
        for done in bench.completed[first:]:
            if done["header"] != FIRST_LOGICAL + index:
                continue
            expected = new if done["grant"] > access else old
            assert done["entry"] == expected, (
                f"lookup granted in cycle {done['grant']}, write in cycle {access}: "
                f"{entry_text(done['entry'])}, expected {entry_text(expected)}")
            outcomes["new" if expected == new else "old"] += 1
            close += abs(done["grant"] - access) <= 2
    bench.log.info(f"race outcomes {outcomes}, {close} within the RAM pipeline")
    assert outcomes["old"] and outcomes["new"] and close >= 20, f"races not exercised: {outcomes}, {close}"
    await bench.finish()


@cocotb.test()
async def test_wait_bound_under_lookups(dut):
    rng = rng_for("wait_bound")
    bench = Bench(dut, watchdog=scaled(8000) + 1000)
    await bench.start(scrub_period=5)
    written = rng.sample(range(LOOKUP_WORDS), 40)
    for index in written:
        bench.submit(True, index, random_entry(rng))
    await bench.drain(limit=1000)
    headers = [FIRST_LOGICAL + index for index in written]
    for index in rng.sample(range(LOOKUP_WORDS), 60):
        bench.flip(index, flip_mask(rng, 1))
    for cycle in range(scaled(6000)):
        await saturate(bench, rng, headers)
        if not bench.config_queue and bench.config is None:
            bench.submit(rng.random() < 0.5, rng.choice(written), random_entry(rng))
        if cycle % 300 == 0:
            # at most two flipped bits a word, as SECDED only promises to detect two
            index = rng.choice(written)
            word = bench.model.words[index]
            pending = sum(popcount(bits) for where, bits in bench.flips if where == index)
            if word is not None and popcount(word.noise) + pending < 2:
                bench.flip(index, flip_mask(rng, 1))
        await bench.step()
    waits = [result["access"] - result["start"] for result in bench.config_results]
    bench.log.info(f"configuration waits {min(waits)} to {max(waits)} cycles over {len(waits)} accesses")
    assert max(waits) <= WAIT_LIMIT, f"a configuration access waited {max(waits)} cycles"
    stats = bench.model.stats
    for name in ("config_ahead_of_lookups", "scrub_ahead_of_lookups", "writebacks"):
        assert stats.get(name, 0) > 0, f"no {name} under continuous lookups: {stats}"
    await bench.finish()


@cocotb.test()
async def test_idle_lookup_not_delayed(dut):
    rng = rng_for("idle_lookup")
    bench = Bench(dut, watchdog=scaled(6000) + 1000)
    await bench.start(scrub_period=2)
    for index in range(0, LOOKUP_WORDS, 7):
        bench.submit(True, index, random_entry(rng))
    await bench.drain(limit=1000)
    gap = 0
    for _ in range(scaled(5000)):
        if not bench.config_queue and bench.config is None:
            bench.submit(rng.random() < 0.5, rng.randrange(WORDS), random_entry(rng))
        gap -= 1
        if gap <= 0 and not any(agent.state != "idle" for agent in bench.ports):
            bench.lookup(rng.randrange(PORTS), FIRST_LOGICAL + rng.randrange(LOOKUP_WORDS))
            gap = rng.randint(3, 25)
        await bench.step()
    await bench.drain()
    for done in bench.completed:
        assert done["grant"] == done["request"], f"lookup delayed by background work: {done}"
    assert len(bench.completed) > 100 and bench.model.stats.get("scrub_reads", 0) > 500
    await bench.finish()


# SECDED
@cocotb.test()
async def test_code_properties(dut):
    rng = rng_for("code_properties")
    bench = Bench(dut, watchdog=4000)
    await bench.start()
    units = [1 << bit for bit in range(DATA_BITS)]
    randoms = [random_entry(rng) for _ in range(40)]
    pairs = [(rng.choice(randoms + units), rng.choice(randoms + units)) for _ in range(60)]
    wanted = [0] + units + randoms + [a ^ b for a, b in pairs] + [ENTRY_MASK]
    for slot, entry in enumerate(wanted):
        bench.submit(True, slot % WORDS, entry)
    await bench.drain(limit=3000)
    code = bench.model.code_of
    missing = [entry for entry in wanted if entry not in code]
    assert not missing, f"no code word seen for {missing[:4]}"
    assert len({code[entry] for entry in set(wanted)}) == len(set(wanted)), "two entries share a code word"

    # A Hamming code with an overall parity bit is linear up to a constant.
    for a, b in pairs:
        assert code[a] ^ code[b] ^ code[0] == code[a ^ b], f"code of {a:#x} ^ {b:#x} is not linear"
    parities = {popcount(code[entry]) & 1 for entry in set(wanted)}
    assert len(parities) == 1, "code words do not share one overall parity"
    used = 0
    for entry in units:
        used |= code[entry] ^ code[0]
    assert used == (1 << WORD_BITS) - 1, f"stored bits {~used & ((1 << WORD_BITS) - 1):#09x} never change"
    weights = sorted(popcount(code[entry] ^ code[0]) for entry in units)
    bench.log.info(f"weights of the 19 unit code words: {weights}")
    await bench.finish()


@cocotb.test()
async def test_single_bit_every_position(dut):
    rng = rng_for("single_bit")
    bench = Bench(dut, watchdog=scaled(12000) + 2000)
    await bench.start()
    entries = [0, ENTRY_MASK, 0x55555, 0x2AAAA] + [random_entry(rng) for _ in range(4)]
    words = [0, LOOKUP_WORDS - 1] + rng.sample(range(1, LOOKUP_WORDS - 1), len(entries) - 2)
    for index, entry in zip(words, entries):
        await bench.write(index, entry)
        for bit in range(WORD_BITS):
            bench.flip(index, 1 << bit)
            await bench.step()
            done = await bench.lookup_once(rng.randrange(PORTS), FIRST_LOGICAL + index)
            assert done["entry"] == entry and not done["uncorrectable"], (
                f"word {index} bit {bit}: lookup gave {entry_text(done['entry'])}, wrote {entry_text(entry)}")
            result = await bench.read(index)
            assert result["entry"] == entry and not result["uncorrectable"], (
                f"word {index} bit {bit}: read gave {entry_text(result['entry'])}, wrote {entry_text(entry)}")
            assert bench.memory_word(index) == bench.model.words[index].raw, "a lookup or read wrote back"
            bench.flip(index, 1 << bit)
            await bench.step()
    expected = len(entries) * WORD_BITS
    seen = bench.model.stats.get("lookup_corrected", 0)
    assert seen == expected, f"{seen} corrected pulses for {expected} single-bit lookups"
    assert bench.model.stats.get("config_read_corrected", 0) == expected
    await bench.finish()


@cocotb.test()
async def test_double_bit_errors(dut):
    rng = rng_for("double_bit")
    bench = Bench(dut, watchdog=scaled(14000) + 2000)
    await bench.start()
    index = rng.randrange(LOOKUP_WORDS)
    await bench.write(index, random_entry(rng))
    cases = [(index, (1 << a) | (1 << b)) for a in range(WORD_BITS) for b in range(a + 1, WORD_BITS)]
    for _ in range(scaled(120)):
        other = rng.randrange(LOOKUP_WORDS)
        cases.append((other, flip_mask(rng, 2)))
    for number, (word, bits) in enumerate(cases):
        if bench.model.words[word].entry == 0 and word != index:
            await bench.write(word, random_entry(rng))
        bench.flip(word, bits)
        await bench.step()
        done = await bench.lookup_once(rng.randrange(PORTS), FIRST_LOGICAL + word)
        assert done["uncorrectable"], f"word {word} bits {bits:#09x}: lookup not flagged: {done}"
        if number % 4 == 0:
            result = await bench.read(word)
            assert result["uncorrectable"], f"word {word} bits {bits:#09x}: read not flagged: {result}"
        assert bench.memory_word(word) == bench.model.words[word].raw, "an uncorrectable word was rewritten"
        bench.flip(word, bits)
        await bench.step()
    assert bench.model.stats.get("lookup_uncorrectable", 0) == len(cases)
    await bench.finish()


@cocotb.test()
async def test_staged_word_upset(dut):
    """A configuration write stores the encoded word as given, so an upset of the staged word
    is corrected or flagged like an upset in the RAM."""
    rng = rng_for("staged_word")
    bench = Bench(dut, watchdog=scaled(20000) + 2000)
    await bench.start()
    words = rng.sample(range(LOOKUP_WORDS), 6)
    entries = {index: random_entry(rng) for index in words}
    for index in words:
        await bench.write(index, entries[index])
    singles = 0
    for bit in range(WORD_BITS):
        index = words[bit % len(words)]
        await bench.write(index, entries[index], flip=1 << bit)
        assert bench.memory_word(index) == bench.model.words[index].raw, "staged word not stored as given"
        done = await bench.lookup_once(rng.randrange(PORTS), FIRST_LOGICAL + index)
        assert done["entry"] == entries[index] and not done["uncorrectable"], (
            f"word {index} staged with bit {bit} upset: lookup gave {entry_text(done['entry'])}")
        result = await bench.read(index)
        assert result["entry"] == entries[index] and not result["uncorrectable"], (
            f"word {index} staged with bit {bit} upset: read gave {entry_text(result['entry'])}")
        singles += 1
    for _ in range(scaled(40)):
        index = rng.choice(words)
        await bench.write(index, entries[index], flip=flip_mask(rng, 2))
        done = await bench.lookup_once(rng.randrange(PORTS), FIRST_LOGICAL + index)
        assert done["uncorrectable"], f"word {index} staged with two bits upset: lookup not flagged: {done}"
    for index in words:
        await bench.write(index, entries[index])
    assert bench.model.stats.get("lookup_corrected", 0) == singles
    assert bench.model.stats.get("lookup_uncorrectable", 0) == scaled(40)
    await bench.finish()


# SCRUBBER
@cocotb.test()
async def test_scrub_period_and_coverage(dut):
    bench = Bench(dut, watchdog=scaled(16000) + 4000)
    await bench.start()
    await bench.run(scaled(3000))
    assert not bench.model.scrub_reads, f"scrub reads with period 0: {bench.model.scrub_reads[:3]}"

    problems = []
    for period in (1, 2, 3, 7, 40):
        bench.scrub_period = period
        reads = bench.model.scrub_reads
        start = len(reads)
        wanted = WORDS + 2 if period <= 3 else 24
        await bench.run((period + 1) * (wanted + 2))
        # The first two reads after the change may fall anywhere.
        cycles = [cycle for cycle, _ in reads[start + 2:]]
        intervals = sorted({b - a for a, b in zip(cycles, cycles[1:])})
        bench.log.info(f"period {period}: {len(reads) - start} scrub reads, intervals {intervals}")
        if intervals != [period]:
            problems.append(f"intervals {intervals} with period {period}")
        if len(cycles) < wanted:
            problems.append(f"{len(cycles)} reads in {(period + 1) * (wanted + 2)} cycles with period {period}")
        elif period <= 3:
            covered = [index for _, index in reads[start + 2:start + 2 + WORDS]]
            missing = set(range(LOOKUP_WORDS)) - set(covered)
            if missing:
                problems.append(f"{len(missing)} words not scrubbed in {WORDS} reads, such as {sorted(missing)[:5]}")
            if WORDS - 1 in covered:
                problems.append(f"word {WORDS - 1} scrubbed")

    async def next_read():
        count = len(reads)
        await bench.until(lambda: len(reads) > count, 400, "a scrub read")
        return reads[-1][0]

    # A new period waits for the next read, a stop is at once and a restart reads at once.
    reads = bench.model.scrub_reads
    for trial in range(6):
        bench.scrub_period = 50
        await next_read()
        last = await next_read()
        await bench.run(10 + trial)
        bench.scrub_period = 5 + trial
        changed = await next_read()
        following = await next_read()
        if (changed - last, following - changed) != (50, 5 + trial):
            problems.append(f"period 50 changed to {5 + trial} mid-wait: reads after {changed - last} "
                            f"and {following - changed} cycles")
        await bench.run(trial)
        bench.scrub_period = 0
        count = len(reads)
        await bench.run(200)
        if len(reads) != count:
            problems.append(f"scrub read {reads[-1][0] - bench.cycle + 200} cycles after the stop")
        bench.scrub_period = 30
        await bench.step()
        if reads[-1][0] != bench.cycle:
            problems.append("no scrub read in the cycle the scrubber was started again")
    assert not problems, "scrub reads: " + "; ".join(problems)
    await bench.finish()


@cocotb.test()
async def test_scrub_repairs(dut):
    rng = rng_for("scrub_repairs")
    bench = Bench(dut, watchdog=scaled(6000) + 3000)
    await bench.start()
    written = rng.sample(range(LOOKUP_WORDS), 60)
    for index in written:
        bench.submit(True, index, random_entry(rng))
    await bench.drain(limit=1000)
    single = rng.sample(written, 30)
    double = rng.sample([index for index in written if index not in single], 10)
    for index in single:
        bench.flip(index, flip_mask(rng, 1))
    for index in double:
        bench.flip(index, flip_mask(rng, 2))
    await bench.step()
    before = {index: bench.memory_word(index) for index in double}
    bench.scrub_period = 2
    await bench.run(WORDS * 2 + 60)
    bench.scrub_period = 0
    await bench.run(WAIT_LIMIT)

    scrubbed = {index for _, index in bench.model.scrub_reads}
    repaired = {writeback.index for writeback, _ in bench.model.writebacks_done}
    events = {(kind, index) for _, kind, index, source in bench.model.events_seen if source == "scrub"}
    for index in single:
        if index in scrubbed:
            assert index in repaired, f"word {index} with a single-bit error was not written back"
            assert ("corrected", index) in events, f"no corrected pulse for word {index}"
    for index in double:
        if index in scrubbed:
            assert ("uncorrectable", index) in events, f"no uncorrectable pulse for word {index}"
            assert bench.memory_word(index) == before[index], f"word {index} was rewritten"
    missed = sorted((set(single) | set(double)) - scrubbed)
    assert not missed, f"words not scrubbed in {WORDS} periods: {missed}"
    for index in sorted(set(single) | set(double)):
        done = await bench.lookup_once(rng.randrange(PORTS), FIRST_LOGICAL + index)
        assert done["uncorrectable"] == (index in double), f"lookup after scrubbing: {done}"
    await bench.finish()


@cocotb.test()
async def test_scrub_writeback_cancel(dut):
    rng = rng_for("scrub_cancel")
    bench = Bench(dut, watchdog=scaled(30000) + 3000)
    await bench.start()
    for index in range(WORDS):
        bench.flip(index, flip_mask(rng, 1))
    await bench.step()
    bench.scrub_period = 24
    counts = {}
    for trial in range(scaled(120)):
        reads = bench.model.scrub_reads
        start = len(reads)
        await bench.until(lambda: len(reads) > start, 200, "a scrub read")
        read_cycle, index = reads[-1]
        if not popcount(bench.model.words[index].noise):
            bench.flip(index, flip_mask(rng, 1))
            continue
        scenario = ("same", "same", "other", "read", "loaded")[trial % 5]
        counts[scenario] = counts.get(scenario, 0) + 1
        target = index if scenario in ("same", "loaded", "read") else (index + 1 + rng.randrange(10)) % WORDS
        cancelled = bench.model.stats.get("writebacks_cancelled", 0)
        bench.submit(scenario != "read", target, random_entry(rng))
        if scenario == "loaded":
            for _ in range(rng.randint(1, 24)):
                await saturate(bench, rng, [FIRST_LOGICAL + rng.randrange(LOOKUP_WORDS)])
                await bench.step()
        await bench.drain()
        now = bench.model.stats.get("writebacks_cancelled", 0)
        if scenario in ("same", "loaded"):
            assert now == cancelled + 1, f"write to word {index} after its scrub read did not cancel"
        else:
            assert now == cancelled, f"{scenario}: write-back of word {index} cancelled"
            assert any(wb.index == index and wb.read == read_cycle for wb, _ in bench.model.writebacks_done), (
                f"{scenario}: word {index} not written back")
        if not bench.model.words[index].noise:
            bench.flip(index, flip_mask(rng, 1))
    bench.log.info(f"cancel scenarios {counts}")
    await bench.finish()


# RANDOM
@cocotb.test()
async def test_random_mix(dut):
    rng = rng_for("random_mix")
    cycles = scaled(20000)
    bench = Bench(dut, watchdog=cycles + 4000)
    await bench.start(scrub_period=rng.choice((1, 4, 9)))
    hot = [rng.randrange(LOOKUP_WORDS) for _ in range(8)]
    resets = sorted(rng.sample(range(2000, cycles), 2))
    load = 0.1
    for cycle in range(cycles):
        if cycle % 1000 == 0:
            bench.scrub_period = rng.choice((0, 1, 2, 4, 9, 33))
            load = rng.choice((0.02, 0.1, 0.4, 1.0))
        if resets and cycle == resets[0]:
            resets.pop(0)
            await bench.reset(cycles=rng.randint(1, 3), wait_ready=False)
            continue
        for port in bench.idle_ports():
            if rng.random() < load:
                index = rng.choice(hot) if rng.random() < 0.5 else rng.randrange(LOOKUP_WORDS)
                bench.lookup(port, FIRST_LOGICAL + index)
        if not bench.config_queue and rng.random() < 0.08:
            index = rng.choice(hot) if rng.random() < 0.5 else rng.randrange(WORDS)
            bench.submit(rng.random() < 0.6, index, random_entry(rng))
        if bench.model.clear_done and rng.random() < 0.03:
            index = rng.choice(hot) if rng.random() < 0.3 else rng.randrange(WORDS)
            word = bench.model.words[index]
            pending = sum(popcount(bits) for where, bits in bench.flips if where == index)
            if word is not None and popcount(word.noise) + pending < 2:
                bench.flip(index, flip_mask(rng, 1))
        await bench.step()
    stats = bench.model.stats
    for name in ("lookups", "config_reads", "config_writes", "scrub_reads", "lookup_corrected",
                 "scrub_corrected", "writebacks", "reset_cycles"):
        assert stats.get(name, 0) > 0, f"random run never reached {name}: {stats}"
    await bench.finish()


# UNPROTECTED POINTERS
@cocotb.test()
async def test_pointer_upsets(dut):
    """An upset scrub or round-robin pointer out of range is used as 0 and the table goes on."""
    rng = rng_for("pointer_upsets")
    bench = Bench(dut, watchdog=12000)
    await bench.start(scrub_period=2)
    headers = [FIRST_LOGICAL + index for index in range(LOOKUP_WORDS)]
    table = bench.dut.u_table
    reads = bench.model.scrub_reads

    for scrub_value, rotate_value in ((250, 31), (223, 17), (255, 24)):
        await bench.run(60)
        # No port shows the two pointers, so they are reached by name, just after the read-only
        # phase in which the bench samples and well before the next rising edge.
        await Timer(1, unit="ps")
        table.scrub_index_q.value = scrub_value
        table.rotate_q.value = rotate_value
        bench.model.scrub_index = None
        count = len(reads)
        await bench.until(lambda: len(reads) > count, 400, "a scrub read after the upset")
        # The read due at the upset may already have taken word 0 before the bench saw it, so the
        # first read seen is word 0 or word 1, and never a word past the table.
        assert reads[count][1] <= 1, f"scrub pointer {scrub_value}: reads {reads[count - 3:count + 3]}"

        # every port keeps asking, so a stuck round-robin search would stop the lookups
        before = bench.model.stats.get("lookups", 0)
        for _ in range(200):
            await saturate(bench, rng, headers)
            await bench.step()
        assert bench.model.stats.get("lookups", 0) - before > 150, bench.model.stats

    await bench.finish()
    assert not bench.model.late, bench.model.late[:3]


@cocotb.test()
async def test_counter_parity(dut):
    """An upset of a table register under parity is reported in the cycle it is seen. The clear
    index and the configuration age restart from zero, an upset clear index clears nothing once
    the clear is done, and an upset write-back index cancels its write-back."""
    rng = rng_for("counter_parity")
    bench = Bench(dut, watchdog=40000)
    await bench.start(scrub_period=3)
    words = rng.sample(range(LOOKUP_WORDS), 8)
    for index in words:
        bench.submit(True, index, random_entry(rng))
    await bench.drain()
    table = bench.dut.u_table
    for name, register in (("clear index", table.u_clear_index), ("configuration age", table.u_config_age)):
        for _ in range(6):
            await bench.run(rng.randint(1, 20))
            # reached by name just after the bench has sampled the cycle, as in test_pointer_upsets
            await Timer(1, unit="ps")
            value = known(register.value_q.value)
            register.value_q.value = value ^ (1 << rng.randrange(len(register.value_q)))
            await ReadOnly()
            assert known(bench.dut.parity_err_o.value) == 1, f"upset of the {name} not reported"
            await bench.step()
            assert known(register.value_q.value) == 0, f"{name} did not restart from zero after its upset"
            bench.model.count("counter_upsets")

    # The write-back index, while a write-back waits behind lookups and while none is due. The
    # waiting write-back is cancelled, and the next scrub pass finds the error again.
    index_register = table.u_writeback_index
    cancelled = 0
    for trial in range(8):
        waiting = trial % 2 == 0
        if waiting:
            index = rng.choice(words)
            if popcount(bench.model.words[index].noise) == 0:
                bench.flip(index, flip_mask(rng, 1))
            for _ in range(4000):
                await saturate(bench, rng, [FIRST_LOGICAL + word for word in words])
                await bench.step()
                pending = known(table.writeback_q.value) >> INDEX_BITS & 1
                if pending and not (bench.seen.ram is not None and bench.seen.ram[0]):
                    break
            else:
                raise Violation("no write-back waiting behind lookups")
        else:
            await bench.drain()
        await Timer(1, unit="ps")
        value = known(index_register.value_q.value)
        index_register.value_q.value = value ^ (1 << rng.randrange(INDEX_BITS))
        await ReadOnly()
        assert known(bench.dut.parity_err_o.value) == 1, "upset of the write-back index not reported"
        if waiting:
            for writeback in bench.model.writebacks:
                writeback.optional = True
        await bench.step()
        assert not known(table.writeback_q.value) >> INDEX_BITS & 1, "write-back kept after its index was upset"
        cancelled += waiting
    assert cancelled == 4

    for index in words:
        done = await bench.lookup_once(rng.randrange(PORTS), FIRST_LOGICAL + index)
        assert done["entry"] == bench.model.words[index].entry, f"word {index} changed after counter upsets"
    await bench.finish()
