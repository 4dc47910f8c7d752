import logging
import os
import random
from dataclasses import replace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, FallingEdge, First, Timer
from cocotb.utils import get_sim_time
from cocotbext.apb import ApbBus, ApbMaster

from dn_agents import (
    CHAR_MASK, CHAR_W, DOWN, ERR, UP, HostItem, HostSink, HostSource, Link, NetSink, NetSource, SourceItem,
)
from dn_checkers import TxChecker
from dn_model import (
    AGE_PERIOD, COUNTERS, DELIVERED, IRQ_STATUS, NETS, REGISTER_NAMES, SENT, TEST_CONFIG, TWINS, Copy, DnConfig, DnModel,
    format_chars, is_end,
)
from dn_network import NetworkModel, RemoteNode
from pins import PinAccess

CLOCK_PERIOD_PS = 2500
BULK_DEST = 40  # destination of the harness's bulk packets
# The model takes a register write when the test asks for it and the interface in the setup
# cycle, up to this many cycles later.
WRITE_LAG = 4
RESET_CYCLES = 4
OUTPUTS_IN_RESET = ("host_tx_ready", "host_rx_valid", "net_tx_valid", "net_rx_ready", "apb_pready", "irq")


def with_filter_size(config):
    """The configuration with the filter size that the small-filter build compiled in, if any."""
    for define in os.environ.get("DV_DEFINES", "").split():
        name, _, value = define.partition("=")
        if name == "WWK_DN_FILTER_ENTRIES":
            return replace(config, filter_entries=int(value))
    return config


def build_config():
    """Model configuration of the harness, with TMR as the make rules compiled it."""
    defines = os.environ.get("DV_DEFINES")
    if defines is None:
        raise AssertionError("DV_DEFINES is not set, so the build under test is unknown; "
                             "run the tests through the make targets")
    # the synthesized netlist is the default build
    if "WWK_DN_NETLIST" in defines.split():
        return DnConfig()
    return DnConfig(**{**TEST_CONFIG.__dict__, "tmr": "WWK_TMR_OFF" not in defines.split()})


def payload(rng, low, high):
    """Random data bytes, from `low` to `high` of them."""
    return [rng.randrange(256) for _ in range(rng.randint(low, high))]


class DnEnv(PinAccess):
    """Testbench of the dual-network interface, served by one coroutine at every falling edge.

    Outputs are sampled and inputs driven half a cycle before the rising edge that samples
    them, so a transfer is known in the cycle it is set up. Cycle numbers count falling
    edges from the start of the test. The release cycle is the cycle in which rst_n is
    driven high.
    """

    outputs_in_reset = OUTPUTS_IN_RESET

    def __init__(self, dut, seed=1, watchdog=50_000, latency=(8, 16)):
        self.dut = dut
        self.log = logging.getLogger("cocotb.dn")
        # DN_TRACE=1 logs every copy, verdict and aging step
        self.log.setLevel(logging.DEBUG if os.environ.get("DN_TRACE") else logging.INFO)
        # DN_SEED other than 1 moves every test to other seeds, for exploration
        self.seed = seed + int(os.environ.get("COCOTB_RANDOM_SEED", "1")) - 1
        self.rng = random.Random(self.seed)
        self.config = with_filter_size(build_config())
        self.model = DnModel(self.config)
        self.cycle = 0
        self.watchdog = watchdog
        self.events = {}
        self.written = {}

        rng = lambda: random.Random(self.rng.getrandbits(32))
        self.host = HostSource(rng())
        self.host_sink = HostSink(rng())
        self.links = [Link(net) for net in NETS]
        self.sinks = [NetSink(net, rng()) for net in NETS]
        self.sources = [NetSource(net, rng()) for net in NETS]
        self.networks = [NetworkModel(self, net, rng(), latency=latency) for net in NETS]
        self.tx = TxChecker(self)

        self.in_reset = False
        self.reset_left = 0
        self.release = None
        self.reset_done = Event()
        self.on_release = []
        self.keep_host_queue = True
        self.check_host = True  # match host packets with the model's committed copies
        self.paused = None
        self.offer_in_reset = False
        self.last_activity = 0

        self.copies_in = []     # every Copy the receivers took, in order
        self.delivered = []     # (chars, net, first valid, EOP cycle)
        self.rx_stall = [0, 0]  # cycles net_rx_ready was low with a character offered
        self.age_steps = []     # cycles of the model's aging steps
        self.expiry_steps = []  # (cycle, entries freed) of the steps that freed any

        logging.getLogger("cocotb.apb_host").setLevel(logging.WARNING)
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "apb"), dut.clk, timeout_max=2000)
        self.apb.log.setLevel(logging.WARNING)
        self.bank = self  # for the router's ApbWatch

    # SCHEDULING

    def at(self, cycle, action):
        if cycle <= self.cycle:
            raise ValueError(f"cycle {cycle} is not in the future (now {self.cycle})")
        self.events.setdefault(cycle, []).append(action)

    def fail(self, text):
        raise AssertionError(f"cycle {self.cycle}: {text}")

    # START AND RESET

    async def start(self, reset_cycles=RESET_CYCLES):
        dut = self.dut
        dut.clk.value = 0
        dut.rst_n.value = 1
        await Timer(1, unit="ps")
        dut.rst_n.value = 0
        self.written["rst_n"] = 0
        for name in ("host_tx_char", "host_tx_valid", "host_rx_ready", "net_tx_ready", "net_rx_char",
                     "net_rx_valid", "net_link_err", "bulk_start", "bulk_count", "bulk_seq_first"):
            self._write(name, 0)
        self._write("net_link_up", 3)
        await Timer(1, unit="ns")
        self.in_reset = True
        self.reset_left = reset_cycles
        self.reset_done.clear()
        cocotb.start_soon(self.run())
        cocotb.start_soon(Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start(start_high=False))
        await self.reset_done.wait()

    async def reset(self, cycles=RESET_CYCLES, at=None):
        """Reset the interface (and its codecs and host) for `cycles` cycles. Returns the release cycle."""
        self.reset_done.clear()

        def enter():
            self.reset_left = cycles

        if at is None:
            self.reset_left = cycles
        else:
            self.at(at, enter)
        await self.reset_done.wait()
        return self.release

    def _enter_reset(self):
        self.log.info("cycle %d: reset asserted", self.cycle)
        self._write("rst_n", 0)
        self.in_reset = True
        for net in NETS:
            copy = self.sinks[net].lost()
            if copy is not None:
                self._copy_out(copy)
            self.sinks[net].reset()
            item = self.sources[net].item
            self.sources[net].reset(keep_queue=True)
            if item is not None and item.cycles:
                self.log.info("cycle %d: reset cut %s after %d characters", self.cycle, item, len(item.cycles))
        self.host.reset(keep_queue=self.keep_host_queue)
        self.host_sink.reset()
        self.model.reset()
        self.tx.reset()
        for net in NETS:
            self.model.link_up[net] = self.links[net].up

    def _reset_cycle(self):
        if not self.in_reset:
            self._enter_reset()
        else:
            self._check_reset_outputs()
        for name in ("host_tx_valid", "net_rx_valid", "net_tx_ready", "host_rx_ready", "net_link_err"):
            self._write(name, 0)
        if self.offer_in_reset:
            self._write("host_tx_char", 40)
            for name in ("host_tx_valid", "host_rx_ready"):
                self._write(name, 1)
            for name in ("net_rx_valid", "net_tx_ready"):
                self._write(name, 3)
        self.reset_left -= 1
        if not self.reset_left:
            self._write("rst_n", 1)
            self.in_reset = False
            self.release = self.cycle
            self.model.release(self.cycle)
            self.log.info("cycle %d: reset released", self.cycle)
            self.reset_done.set()
            actions, self.on_release = self.on_release, []
            for action in actions:
                action()


    def _char(self, name, index=0):
        text = str(getattr(self.dut, name).value)
        high = len(text) - CHAR_W * index
        field = text[high - CHAR_W:high]
        try:
            return int(field, 2)
        except ValueError:
            self.fail(f"{name}[{index}] is unknown ({field})")

    # LINKS

    def drop_link(self, net, err=True, down=20, cycle=None, offer_in_pulse=False):
        """Lose the link of `net` in `cycle` (the next by default) and restart it `down` cycles later.

        With `offer_in_pulse` the codec still offers a character in the cycle of the error pulse,
        and the copy it was sending is cut only after that cycle."""
        start = self.cycle + 1 if cycle is None else cycle
        link = self.links[net]

        def cut_source():
            item = self.sources[net].lost()
            if item is not None:
                self._copy_in(net, item, chars=list(item.chars[:len(item.cycles)]), cut=True)

        def lose():
            if link.state is not UP:
                return
            link.state = ERR if err else DOWN
            link.offer_in_pulse = err and offer_in_pulse
            link.losses += 1
            self.model.link_up[net] = False
            copy = self.sinks[net].lost()
            if copy is not None:
                self._copy_out(copy)
            if link.offer_in_pulse:
                self.at(start + 1, cut_source)
            else:
                cut_source()

        def restart():
            link.state = UP
            self.model.link_up[net] = True

        self.at(start, lose)
        self.at(start + (1 if err else 0) + down, restart)

    def link_down(self, net, err=False):
        """Take the link down until link_restore."""
        self.drop_link(net, err=err, down=10 ** 9)

    def link_restore(self, net):
        self.links[net].state = UP
        self.model.link_up[net] = True

    # CLOCKED LOOP

    async def run(self):
        falling = FallingEdge(self.dut.clk)
        while True:
            await falling
            if self.paused is not None:
                await self.paused.wait()
                continue
            self.cycle += 1
            cycle = self.cycle
            if cycle > self.watchdog:
                raise AssertionError(f"watchdog: test still running after {self.watchdog} cycles")
            actions = self.events.pop(cycle, None)
            if actions:
                for action in actions:
                    action()
            if self.reset_left:
                self._reset_cycle()
                continue
            self._step(cycle)

    def _step(self, cycle):
        host_tx_ready = self._read("host_tx_ready")
        host_rx_valid = self._read("host_rx_valid")
        net_tx_valid = self._read("net_tx_valid")
        net_rx_ready = self._read("net_rx_ready")

        # HOST TRANSMIT
        char = self.host.offer()
        if char is not None:
            self._write("host_tx_char", char)
            self._write("host_tx_valid", 1)
            if host_tx_ready:
                self.last_activity = cycle
                first = self.host.item.first_cycle is None
                item = self.host.taken(cycle)
                if first:
                    current = item or self.host.item
                    self.tx.host_started(current)
                if item is not None:
                    self.tx.host_finished(item)
        else:
            self._write("host_tx_valid", 0)

        # NETWORK RECEIVE
        rx_valid = 0
        rx_chars = self.written.get("net_rx_char", 0)
        link_up = 0
        link_err = 0
        for net in NETS:
            bit = 1 << net
            link = self.links[net]
            if link.state is ERR:
                link_up |= bit
                link_err |= bit
                link.state = DOWN
                if not link.offer_in_pulse:
                    continue
            elif link.state is DOWN:
                continue
            link_up |= bit
            source = self.sources[net]
            char = source.offer()
            if char is None:
                continue
            rx_valid |= bit
            rx_chars = (rx_chars & ~(CHAR_MASK << CHAR_W * net)) | char << CHAR_W * net
            if not net_rx_ready & bit:
                self.rx_stall[net] += 1
                continue
            self.last_activity = cycle
            item = source.taken(cycle)
            if len(item.cycles) == 1:
                item.node_addr = self.model.node_addr
            if is_end(char):
                self._copy_in(net, item, chars=list(item.chars), cut=False)
            elif item.cut_after is not None and len(item.cycles) >= item.cut_after and link.up:
                self.drop_link(net, err=item.cut_err, down=item.cut_down)

        # NETWORK TRANSMIT
        tx_ready = 0
        for net in NETS:
            sink = self.sinks[net]
            if not self.links[net].up:
                continue
            ready = sink.ready_fn(cycle) if sink.ready_fn is not None else sink.ready()
            if ready:
                tx_ready |= 1 << net
            if net_tx_valid >> net & 1:
                sink.valid_seen(cycle)
                if ready:
                    self.last_activity = cycle
                    copy = sink.taken(cycle, self._char("net_tx_char", net))
                    if copy is not None:
                        self._copy_out(copy)

        # HOST RECEIVE
        ready = self.host_sink.ready()
        if host_rx_valid:
            char = self._char("host_rx_char")
            if self.host_sink.gate is not None and not self.host_sink.gate(char):
                ready = False
            self.host_sink.valid_seen(cycle)
            if ready:
                self.last_activity = cycle
                record = self.host_sink.taken(cycle, char)
                if record is not None:
                    self._delivered(record)

        # VERDICTS AND AGING
        self._advance_model(cycle)
        for network in self.networks:
            network.tick(cycle)

        self._write("net_rx_char", rx_chars)
        self._write("net_rx_valid", rx_valid)
        self._write("net_link_up", link_up)
        self._write("net_link_err", link_err)
        self._write("net_tx_ready", tx_ready)
        self._write("host_rx_ready", int(ready))

    def _advance_model(self, cycle):
        judged, steps = self.model.advance(cycle)
        for copy in judged:
            self.log.debug("cycle %d: net %d %s %s", copy.cycle, copy.net, copy.outcome, format_chars(copy.chars, 5))
        for step, freed in steps:
            self.log.debug("cycle %d: aging step, %d freed", step, freed)
            self.age_steps.append(step)
            if freed:
                self.expiry_steps.append((step, freed))

    # TRANSACTIONS

    def _copy_in(self, net, item, chars, cut):
        copy = Copy(net, chars, cut=cut, node_addr=item.node_addr, cycle=self.cycle)
        item.copy = copy
        outcome = self.model.receive(copy)
        self.copies_in.append(copy)
        if outcome == "check":
            self.model.ask(copy)

    def _copy_out(self, copy):
        self.tx.copy_seen(copy)
        self.networks[copy.net].carry(copy, self.cycle)

    def _delivered(self, record):
        chars, first_valid, eop_cycle, cycles = record
        self.log.debug("cycle %d: host took %s", self.cycle, format_chars(chars, 5))
        net = self.model.deliver(chars) if self.check_host else None
        self.delivered.append((chars, net, first_valid, eop_cycle))

    # BULK SOURCE

    async def bulk(self, count, timeout=None):
        """Send `count` minimal host packets to this node from the harness's own source, with
        this loop paused. Each network hands every copy straight back to its receiver, the host
        takes every packet, and the harness checks each copy's sequence number. Returns
        (packets sent, copies seen, packets delivered, sequence errors, cycles)."""
        if self.host.busy or self.busy():
            self.fail("the bulk source needs an idle interface")
        if self.model.filter.used:
            self.fail("the bulk source needs an empty filter, because it moves the insertion pointer unseen")
        if self.model.node_addr != BULK_DEST or not all(self.model.qualifies(net) for net in NETS):
            self.fail(f"the bulk source needs NODE_ADDR {BULK_DEST} and both networks")
        dut = self.dut
        self.paused = Event()
        await FallingEdge(dut.clk)
        start = get_sim_time("ps")
        dut.bulk_count.value = count
        dut.bulk_seq_first.value = self.model.sequence
        dut.bulk_start.value = 1
        await FallingEdge(dut.clk)
        dut.bulk_start.value = 0
        limit = Timer(CLOCK_PERIOD_PS * (timeout or 10 * count + 100), unit="ps")
        done = FallingEdge(dut.bulk_busy)
        if await First(done, limit) is not done:
            self.fail("the bulk source did not finish in time")
        await FallingEdge(dut.clk)
        elapsed = round((get_sim_time("ps") - start) / CLOCK_PERIOD_PS)

        # The loop counted none of the falling edges from the one that started the bulk source,
        # so the model is run through all of them here.
        self._advance_model(self.cycle + elapsed + 1)
        self.cycle += elapsed + 1
        sent, copies, delivered, errors = (int(dut.bulk_sent.value), int(dut.bulk_copies.value),
                                           int(dut.bulk_delivered.value), int(dut.bulk_errors.value))
        # every packet's second copy met its first in the filter, whose entry the first had
        # taken at the insertion pointer
        self.model.skip_sequence(sent)
        self.model.filter.pointer = (self.model.filter.pointer + sent) % self.config.filter_entries
        for net in NETS:
            self.model.count(SENT[net], sent)
        self.model.count(TWINS, sent)
        self.model.count(DELIVERED, sent)
        self.last_activity = self.cycle
        resume, self.paused = self.paused, None
        resume.set()
        return sent, copies, delivered, errors, elapsed

    # TRAFFIC

    def send(self, chars, **options):
        item = HostItem(chars, **options)
        self.host.queue.append(item)
        return item

    def node(self, source, sequence=0):
        return RemoteNode(self, source, sequence)

    def inject(self, net, chars, delay=0, **options):
        """Offer a copy on `net` directly, `delay` cycles from now."""
        item = SourceItem(chars, **options)
        self.networks[net].schedule(item, self.cycle + 1 + delay)
        return item

    def backpressure(self, host_rx=None, net_tx=None, host_gap=None, net_gap=None):
        if host_rx is not None:
            self.host_sink.ready_prob = host_rx
        if net_tx is not None:
            for sink in self.sinks:
                sink.ready_prob = net_tx
        if host_gap is not None:
            self.host.gap = host_gap
        if net_gap is not None:
            for source in self.sources:
                source.gap = net_gap

    # REGISTERS

    async def write(self, addr, data, strb=0xF):
        if addr & 0xFFC == AGE_PERIOD:
            # the step in between would load the new period in the model alone
            await self.until(lambda: self.cycles_to_age_step() > WRITE_LAG, limit=self.config.age_tick_cycles + 2)
        error = self.model.reg_write(addr, data, strb)
        await self.apb.write(addr, data, strb=strb, error_expected=bool(error))
        return error

    async def read(self, addr, check=True):
        got = await self.apb.read(addr, error_expected=bool(self.model.reg_read(addr)[1]))
        got = int.from_bytes(got, "little")
        want, _ = self.model.reg_read(addr)
        if check and got != want:
            self.fail(f"read of {addr:#05x} gave {got:#010x}, the model has {want:#010x}")
        return got

    async def check_registers(self, addresses):
        for addr in addresses:
            await self.read(addr)

    async def check_counters(self):
        """Every counter against the model. Without strict transmit checks a copy can be chosen and
        flushed by a link loss before its codec took a character, so SENT_A and SENT_B may only
        exceed the copies seen."""
        for addr in (*COUNTERS, IRQ_STATUS):
            await self.away_from_age_step()
            if addr in SENT and not self.tx.strict:
                got = await self.read(addr, check=False)
                want = self.model.reg_read(addr)[0]
                if not want <= got <= want + self.links[SENT.index(addr)].losses:
                    self.fail(f"{REGISTER_NAMES[addr]} is {got}, {want} copies seen and "
                              f"{self.links[SENT.index(addr)].losses} link losses")
                continue
            await self.read(addr)

    async def check_irq(self):
        await self.cycles(3)
        got = self._read("irq")
        if got != self.model.irq:
            self.fail(f"irq_o is {got}, the model has {int(self.model.irq)}")

    # TIMING

    async def cycles(self, count):
        await ClockCycles(self.dut.clk, count)

    async def until(self, condition, limit=100_000, step=1):
        start = self.cycle
        while not condition():
            await ClockCycles(self.dut.clk, step)
            if self.cycle - start > limit:
                self.fail(f"condition not met after {limit} cycles")

    async def quiet_end(self):
        """Wait for the end of the quiet time after the last reset."""
        await self.until(lambda: self.cycle > self.release + self.config.quiet_cycles + 2, limit=10 ** 6, step=8)

    async def next_age_step(self):
        """Wait for the model's next aging step and return its cycle."""
        count = len(self.age_steps)
        await self.until(lambda: len(self.age_steps) > count, limit=10_000)
        return self.age_steps[-1]

    def copy_at(self, net, chars, eop_cycle):
        """Offer a copy so that its EOP is taken in `eop_cycle`, the receiver being idle."""
        item = SourceItem(chars)
        self.networks[net].schedule(item, eop_cycle - len(chars))
        return item

    def times_delivered(self, chars):
        """How many packets the host took with exactly these characters."""
        return sum(packet[0] == chars for packet in self.host_sink.packets)

    def cycles_to_age_step(self):
        """Cycles from now to the model's next aging step."""
        return self.model.next_step() - self.cycle

    async def away_from_age_step(self, margin=8, room=12):
        """Wait until the last aging step is `margin` cycles past and the next `room` cycles away,
        so that what depends on aging reads the same in the model and the design."""
        period = self.config.age_tick_cycles * self.model.age_period
        if margin + room >= period:
            raise ValueError(f"no window of {margin} + {room} cycles in an aging period of {period}")
        for _ in range(period * 2):
            left = self.cycles_to_age_step()
            if left >= room and period - left >= margin:
                return
            await ClockCycles(self.dut.clk, 1)
        self.fail("no time away from an aging step")

    def busy(self):
        return (self.host.busy or any(source.busy for source in self.sources) or any(n.busy for n in self.networks)
                or any(sink.chars for sink in self.sinks) or bool(self.host_sink.chars) or self.model.busy
                or (self.check_host and bool(self.model.waiting())))

    async def drain(self, quiet=40, stuck=4000):
        """Wait until all traffic is through and nothing has moved for `quiet` cycles."""
        while True:
            await ClockCycles(self.dut.clk, 8)
            idle = self.cycle - self.last_activity
            if self.busy() and idle < stuck:
                continue
            if idle >= quiet:
                if self.busy():
                    self.fail(f"traffic stuck for {idle} cycles: host {self.host.busy}, "
                              f"sources {[s.busy for s in self.sources]}, in transit "
                              f"{[n.busy for n in self.networks]}, waiting {self.model.waiting()[:4]}")
                return

    async def finish(self, counters=True):
        """Drain, check the transmit side and, with `counters`, every counter against the model."""
        await self.drain()
        stats = self.tx.check_done()
        if self.host.busy:
            self.fail("the host still holds packets the interface never took")
        if counters:
            await self.check_counters()
        stats["delivered"] = len(self.delivered)
        stats["near step"] = self.model.near_step
        stats["turned by step"] = self.model.turned
        self.log.info("finished: %s", stats)
        return stats

