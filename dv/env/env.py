import logging
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Timer
from cocotbext.apb import ApbBus, ApbMaster

from builds import build_options
from links import LINKS, LinkBank, RxItem
from model import EEP, RouterModel, Scoreboard, format_chars
from model.wwk_model import TIMEOUT_LIMIT, TIMEOUT_PRESCALE
from traffic import entry_value, table_address

CLOCK_PERIOD_PS = 2500
TIMECODE_DEADLINE = 4
RESET_CYCLES = 4


class TxRecord:
    __slots__ = ("chars", "cut", "first_valid", "end")

    def __init__(self, chars, cut, first_valid, end):
        self.chars = chars
        self.cut = cut
        self.first_valid = first_valid
        self.end = end

    def __repr__(self):
        state = " cut" if self.cut else ""
        return f"TxRecord({format_chars(self.chars)}{state}, cycles {self.first_valid}..{self.end})"


def strict(packet, item):
    return {}


def at_risk(ports, **flags):
    """Flags for packets that may leave on one of `ports`, strict elsewhere."""
    ports = frozenset(ports)

    def policy(packet, item):
        return flags if packet.ports & ports else {}

    return policy


class Env:
    def __init__(self, dut, seed=1, watchdog=200_000, tmr=None, timecode=None):
        self.dut = dut
        self.log = logging.getLogger("cocotb.env")
        self.log.setLevel(logging.INFO)
        self.rng = random.Random(seed)
        build = build_options()
        self.model = RouterModel(tmr=build["tmr"] if tmr is None else tmr,
                                 timecode=build["timecode"] if timecode is None else timecode)
        self.board = Scoreboard()
        self.retired = []  # scoreboards of traffic cut short by a reset
        self.bank = LinkBank(dut, self, random.Random(self.rng.getrandbits(32)))
        self.bank.watchdog = watchdog
        self.flags = strict
        self.rx_log = []
        self.tx_log = {port: [] for port in LINKS}
        self.tc_pending = {port: deque() for port in LINKS}
        self.tc_arrived = []  # copies of codes that arrived last cycle, not yet filtered
        self.deferred = []
        self.tc_forwarded = 0

        self.apb = ApbMaster(ApbBus.from_prefix(dut, "apb"), dut.clk, timeout_max=4000)
        self.apb.log.setLevel(logging.WARNING)

    @property
    def cycle(self):
        return self.bank.cycle

    # START AND RESET

    async def start(self, reset_cycles=RESET_CYCLES):
        # Reset falls 1 ps after time 0 and the clock starts later. A random start state then
        # sees a falling reset edge, as asynchronous reset flops need, before any clock edge.
        self.dut.clk.value = 0
        self.dut.rst_n.value = 1
        await Timer(1, unit="ps")
        self.dut.rst_n.value = 0
        await Timer(1, unit="ns")
        self.bank.start()
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_PERIOD_PS, unit="ps").start(start_high=False))
        self.bank.reset_done.clear()
        self.bank.reset_left = reset_cycles
        await self.bank.reset_done.wait()

    async def reset(self, cycles=RESET_CYCLES, clear_queues=True):
        self.bank.clear_queues = clear_queues
        self.bank.reset_done.clear()
        self.bank.reset_left = cycles
        await self.bank.reset_done.wait()

    def reset_entered(self):
        self.log.info("cycle %d: reset asserted", self.cycle)

        # packets the codecs were still delivering, which the model never saw
        partial = []
        for codec in self.bank.ports.values():
            if codec.accepted:
                route = self.model.decode(codec.port, codec.accepted[0])
                partial.append((route.ports, codec.accepted[1:] if route.delete else codec.accepted))

        for codec in self.bank.ports.values():
            if codec.received:
                self.tx_packet(codec.port, codec.received, cut=True, first_valid=codec.first_valid)
        for queue in self.tc_pending.values():
            queue.clear()
        self.tc_arrived = []

        waiting, self.deferred = self.deferred, []
        for port, chars, cut, _, cycle in waiting:
            try:
                self.board.observe(port, chars, cut=cut)
            except AssertionError as error:
                if not cut or not any(port in ports and body[:len(chars)] == chars for ports, body in partial):
                    raise AssertionError(f"cycle {cycle}: {error}") from None
        self.board.check_done()
        self.retired.append(self.board)
        self.board = Scoreboard()
        self.model.reset()

    def check_reset_outputs(self):
        for name in ("rx_ready", "tx_valid", "tc_valid_out", "apb_pready", "irq"):
            text = str(getattr(self.dut, name).value)
            if text.strip("0"):
                raise AssertionError(f"cycle {self.cycle}: {name} is {text} while reset is asserted")

    # CODEC TRAFFIC

    def codec(self, port):
        return self.bank.ports[port]

    def backpressure(self, ready=None, gap=None, ports=LINKS):
        for port in ports:
            if ready is not None:
                self.bank.ports[port].ready_prob = ready
            if gap is not None:
                self.bank.ports[port].gap = gap

    def hold(self, port, on=True):
        self.bank.ports[port].ready_hold = on

    def drop_link(self, port, err=True, down=40, cycle=None):
        self.bank.drop_link(port, err=err, down=down, cycle=cycle)

    def send(self, port, chars, **options):
        item = RxItem(chars, **options)
        self.bank.send(port, item)
        return item

    def link_changed(self, port, up):
        self.model.set_link(port, up)

    def rx_packet(self, port, chars, cut, item):
        self.rx_log.append((port, list(chars), cut, item))
        for packet in self.model.rx_packet(port, chars, cut=cut):
            if item.expect:
                flags = item.flags if item.flags is not None else self.flags(packet, item)
                self.board.expect(packet, **flags)
        if self.deferred:
            self._observe_deferred(after=item.start_cycle)

    def tx_packet(self, port, chars, cut, first_valid, end=None):
        self.tx_log[port].append(TxRecord(list(chars), cut, first_valid, end if end is not None else self.cycle))
        try:
            self.board.observe(port, chars, cut=cut)
        except AssertionError as error:
            # A packet can be cut, or ended with EEP after a timeout, before its own end
            # marker reached the input and so before the model has it. Such an observation
            # waits for its expectation.
            if not cut and chars[-1] != EEP:
                raise AssertionError(f"cycle {self.cycle}: {error}") from None
            self.deferred.append((port, list(chars), cut, first_valid, self.cycle))

    def _observe_deferred(self, after=None, final=False):
        """Match held observations, oldest first.

        With `after`, only those that began after that cycle are tried: they are the ones
        the packet whose header came in then can explain. Short truncated packets look
        alike, and this keeps one from taking the expectation of another.
        """
        waiting, self.deferred = self.deferred, []
        for entry in waiting:
            port, chars, cut, first_valid, cycle = entry
            if after is not None and first_valid is not None and first_valid <= after:
                self.deferred.append(entry)
                continue
            try:
                self.board.observe(port, chars, cut=cut)
            except AssertionError as error:
                if final:
                    raise AssertionError(f"cycle {cycle}: {error}") from None
                self.deferred.append(entry)

    # TIME-CODES

    def timecodes_in(self, cycle, codes):
        copies = self.model.timecode_in(codes, filtered=False)
        if copies:
            self.tc_arrived.append((cycle, copies))

    def timecodes_compared(self):
        # A code is compared in the cycle after it arrives, and the link state and enables of
        # that cycle filter its copies. A link lost then gets none.
        arrived, self.tc_arrived = self.tc_arrived, []
        for cycle, copies in arrived:
            for port, code in self.model.timecode_fanout(copies).items():
                self.tc_pending[port].append((code, cycle))

    def timecodes_out(self, cycle, codes):
        for port, code in codes.items():
            pending = self.tc_pending[port]
            if not pending or pending[0][0] != code:
                want = f"{pending[0][0]:#04x}" if pending else "nothing"
                raise AssertionError(f"cycle {cycle}: time-code {code:#04x} on port {port}, expected {want}")
            sent = pending.popleft()[1]
            if not 0 < cycle - sent <= TIMECODE_DEADLINE:
                raise AssertionError(f"cycle {cycle}: time-code {code:#04x} on port {port} "
                                     f"took {cycle - sent} cycles from cycle {sent}")
            self.tc_forwarded += 1

    def send_timecodes(self, codes, cycle=None):
        cycle = self.cycle + 1 if cycle is None else cycle
        self.bank.timecode(cycle, codes)
        return cycle

    # REGISTERS

    async def write(self, addr, data, strb=0xF):
        error = self.model.reg_write(addr, data, strb)
        await self.apb.write(addr, data, strb=strb, error_expected=bool(error))
        return error

    async def read(self, addr, check=True):
        want, error = self.model.reg_read(addr)
        got = await self.apb.read(addr, error_expected=bool(error))
        got = int.from_bytes(got, "little")
        if check and got != want:
            raise AssertionError(f"read of {addr:#05x} gave {got:#010x}, the model has {want:#010x}")
        return got

    async def set_entry(self, header, ports, delete=False, high=False):
        await self.write(table_address(header), entry_value(ports, delete, high))

    async def check_irq(self):
        await self.cycles(3)
        got = int(str(self.dut.irq.value), 2)
        if got != self.model.irq:
            raise AssertionError(f"irq_o is {got}, the model has {int(self.model.irq)}")

    async def check_registers(self, addresses):
        for addr in addresses:
            await self.read(addr)

    async def set_timeout(self, prescale, limit):
        await self.write(TIMEOUT_PRESCALE, prescale)
        await self.write(TIMEOUT_LIMIT, limit)

    # TIMING

    async def cycles(self, count):
        await ClockCycles(self.dut.clk, count)

    async def until(self, condition, step=4, limit=100_000):
        waited = 0
        while not condition():
            await ClockCycles(self.dut.clk, step)
            waited += step
            if waited > limit:
                raise AssertionError(f"condition not met after {limit} cycles")

    def busy(self):
        return any(codec.rx_busy or codec.received for codec in self.bank.ports.values())

    async def drain(self, quiet=64, stuck=3000):
        """Wait until the codecs have sent everything and the outputs went quiet.

        Packets still due when nothing has moved for `stuck` cycles are left for
        check_done to report.
        """
        while True:
            await ClockCycles(self.dut.clk, 16)
            idle = self.cycle - self.bank.last_activity
            if self.busy() and idle < stuck:
                continue
            due = any(not entry.optional for entry in self.board.outstanding())
            if idle >= (stuck if due else quiet):
                return

    async def finish(self, quiet=64):
        await self.drain(quiet=quiet)
        unsent = {port: len(codec.queue) + (codec.item is not None)
                  for port, codec in self.bank.ports.items() if codec.rx_busy}
        if unsent:
            raise AssertionError(f"inputs still hold packets the router never took: {unsent}")
        self._observe_deferred(final=True)
        for port, queue in self.tc_pending.items():
            if queue:
                code, sent = queue[0]
                raise AssertionError(f"time-code {code:#04x} of cycle {sent} never reached port {port}")
        stats = self.board.check_done()
        self.log.info("scoreboard: %s", ", ".join(f"{key} {value}" for key, value in sorted(stats.items())))
        return stats
