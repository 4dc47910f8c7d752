import logging
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, FallingEdge, ReadOnly, Timer
from cocotbext.apb import ApbBus, ApbMaster

from apb_watch import reset_apb_host
from edac_agents import HostItem, RequestDriver, ResponseSink
from edac_backdoor import Memory
from edac_code import CODE_MASK, DATA_MASK
from edac_model import (
    COUNTERS, CTRL, CTRL_INIT_START, CTRL_SCRUB_EN, CTRL_WB_EN, ERROR_LOG, IRQ_STATUS, REGISTER_NAMES, STATUS,
    WB_CANCELLED, EdacConfig, EdacModel, Request, Response, strobe_mask,
)
from pins import PinAccess

CLOCK_PERIOD_PS = 2500
RESET_CYCLES = 4
OUTPUTS_IN_RESET = ("req_ready", "rsp_valid", "apb_pready", "irq")
REQ_INPUTS = ("req_write", "req_addr", "req_wdata", "req_strb", "req_valid")
PUSH_BITS = 35  # rsp_push_t: valid, rdata, corrected, error


def build_config():
    """Model configuration of the build under test, from the defines the make rules compiled it with."""
    defines = os.environ.get("DV_DEFINES")
    if defines is None:
        raise AssertionError("DV_DEFINES is not set, so the build under test is unknown; "
                             "run the tests through the make targets")
    values = dict(define.partition("=")[::2] for define in defines.split())
    return EdacConfig(banks=int(values.get("WWK_EDAC_BANKS", 2)),
                      bank_words=int(values.get("WWK_EDAC_BANK_WORDS", 2048)),
                      tmr="WWK_TMR_OFF" not in values)


class ApbRecord:
    __slots__ = ("setup", "write", "addr", "data", "strb", "want", "error", "got", "got_error", "done", "late")

    def __init__(self, setup, write, addr, data, strb):
        self.setup = setup    # edge that ends the setup cycle, where the transfer is performed
        self.write = write
        self.addr = addr
        self.data = data
        self.strb = strb
        self.want = None      # the model's read value, None where it is open until seen
        self.error = False    # the model's PSLVERR
        self.got = None
        self.got_error = None
        self.done = None      # edge that completes the access phase
        self.late = False     # want read once the issue of the edge before shows at the port

    def __repr__(self):
        kind = f"write {self.data:#010x}/{self.strb:x}" if self.write else "read"
        return f"APB {kind} {self.addr:#05x} performed at edge {self.setup}, done {self.done}"


class EdacEnv(PinAccess):
    """Testbench of the payload EDAC controller, served by one coroutine at every falling edge.

    Edges are the rising clock edges counted from the start of the test. At the falling edge
    after edge e the loop samples the outputs, which hold what edge e made, and drives the
    inputs for edge e + 1, so every transfer is known at the falling edge before its edge. In
    one edge the model takes, in this order: decodes seen at the edge before, the response
    taken, the request taken, the APB transfer performed (a register write or the sampling of
    a read). The decode edge of every response is read from the controller's push into its
    response buffer, which is high in the decode cycle, and a push in the cycle after a decode
    shows that the next request issued in that decode cycle. The write-back rules are so judged
    at their exact edges, also while responses wait. Decodes and issues are applied before the
    scheduled actions and watchers of their falling edge. An APB read samples the register
    before the transfers of its edge, and an APB write acts after them.

    With `probes` False the testbench reads no net inside the controller other than the RAM
    words, as a netlist needs. The response port is then held ready, so every response shows at
    the port from its decode edge and is taken at the next edge, which gives the decode edge
    exactly. An issue shows one cycle later, as the response of that request (see _port_issue).

    Attributes the tests use: `model` (EdacModel), `config`, `rng`, `edge`, `memory` (backdoor),
    `host` (RequestDriver, `gap`), `sink` (ResponseSink, `ready_prob`), `expects` (every
    Expect in request order), `takes` (edges of the request transfers), `apb_records`.
    """

    outputs_in_reset = OUTPUTS_IN_RESET

    def __init__(self, dut, seed=1, watchdog=50_000, probes=True):
        self.dut = dut
        self.probes = probes
        self.log = logging.getLogger("cocotb.edac")
        self.log.setLevel(logging.DEBUG if os.environ.get("EDAC_TRACE") else logging.INFO)
        # EDAC_SEED other than 1 moves every test to other seeds, for exploration
        self.seed = seed + int(os.environ.get("COCOTB_RANDOM_SEED", "1")) - 1
        self.rng = random.Random(self.seed)
        self.config = build_config()
        self.model = EdacModel(self.config)
        self.edge = 0
        self.watchdog = watchdog
        self.events = {}
        self.written = {}

        self.host = RequestDriver(random.Random(self.rng.getrandbits(32)))
        self.sink = ResponseSink(random.Random(self.rng.getrandbits(32)))
        self.expects = []
        self.takes = []
        self.rsp_takes = []
        self.rsp_offered = None   # (value, edge) of the response on the port
        self.in_reset = False
        self.reset_left = 0
        self.release = None
        self.reset_done = Event()
        self.on_release = []
        self.keep_host_queue = False
        self.init_started = None  # edge of the last software start of the init sweep
        self.init_ends = []       # edges at which an init sweep ended, as req_ready showed
        self.last_activity = 0
        self.apb_records = []
        self.apb_current = None
        self.apb_pending = []     # reads awaiting their data, in order
        self.check_irq_pin = True
        self.watchers = []        # called with the edge at every falling edge, before the loop's work
        self.wb_clean = {}        # bank: stored bits of the word its write-back register repairs
        self.pushes = {}          # decode edge: response pushed into the buffer at that edge
        self.write_checks = []    # host writes whose stored word the backdoor has not shown yet
        self.check_writes = True
        self.writes_checked = 0
        self._memory = None
        self.port_guess = None    # (decode edge, next request, issue taken by the model, a rule rests on it)
        self.port_guesses = 0     # write-back decisions taken on that guess and confirmed
        if not probes:
            self.log.info("no internal probes: decode edges from the response port, which is held ready, "
                          "and issue edges one cycle later")

        logging.getLogger("cocotb.apb_host").setLevel(logging.WARNING)
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "apb"), dut.clk, timeout_max=200)
        self.apb.log.setLevel(logging.WARNING)

    # SCHEDULING

    def at(self, edge, action):
        """Run `action` at the falling edge after rising edge `edge`, before the loop's own work."""
        if edge <= self.edge:
            raise ValueError(f"edge {edge} is not in the future (now {self.edge})")
        self.events.setdefault(edge, []).append(action)

    def fail(self, text):
        raise AssertionError(f"edge {self.edge}: {text}")

    @property
    def memory(self):
        if self._memory is None:
            self._memory = Memory(self)
        return self._memory

    # START AND RESET

    async def start(self, reset_cycles=RESET_CYCLES, wait_init=True):
        """Start the clock and reset the controller. With `wait_init`, return once the request
        port is due to be ready after the init sweep."""
        dut = self.dut
        dut.clk.value = 0
        dut.rst_n.value = 1
        await Timer(1, unit="ps")
        dut.rst_n.value = 0
        self.written["rst_n"] = 0
        for name in (*REQ_INPUTS, "rsp_ready"):
            self._write(name, 0)
        await Timer(1, unit="ns")
        self.in_reset = True
        self.reset_left = reset_cycles
        self.reset_done.clear()
        cocotb.start_soon(self.run())
        if self.probes:
            cocotb.start_soon(self._sample_pushes())
        cocotb.start_soon(Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start(start_high=False))
        await self.reset_done.wait()
        if wait_init:
            await self.wait_init()

    async def reset(self, cycles=RESET_CYCLES, at=None, wait_init=True):
        """Hold rst_n low for `cycles` rising edges, from the falling edge after edge `at` or the
        next one. Returns r, the first rising edge with rst_n high."""
        self.reset_done.clear()

        def enter():
            self.reset_left = cycles

        if at is None:
            self.reset_left = cycles
        else:
            self.at(at, enter)
        await self.reset_done.wait()
        if wait_init:
            await self.wait_init()
        return self.release

    async def wait_init(self):
        """Wait until the edge before the model's first possible take after the init sweep."""
        await self.until(lambda: not self.model.init_busy, limit=self.config.bank_words * 4 + 1000)

    def _enter_reset(self):
        self.log.info("edge %d: reset asserted", self.edge)
        self._write("rst_n", 0)
        self.in_reset = True
        self.host.reset(keep_queue=self.keep_host_queue)
        self.model.reset()
        self.rsp_offered = None
        self.pushes.clear()
        self.port_guess = None
        self.irq_model = None
        self.wb_clean.clear()
        self.write_checks.clear()
        self.init_started = None
        self.apb_current = None
        self.apb_pending.clear()
        reset_apb_host(self)

    def _reset_cycle(self):
        self._write("req_valid", 0)
        self._write("rsp_ready", 0)
        if not self.in_reset:
            self._enter_reset()
            return
        self._check_reset_outputs()
        self.reset_left -= 1
        if not self.reset_left:
            self._write("rst_n", 1)
            self.in_reset = False
            self.release = self.edge + 1
            self.model.release(self.release)
            self.log.info("edge %d: reset released, r = %d", self.edge, self.release)
            self.reset_done.set()
            actions, self.on_release = self.on_release, []
            for action in actions:
                action()


    # CLOCKED LOOP

    async def run(self):
        falling = FallingEdge(self.dut.clk)
        while True:
            await falling
            self.edge += 1
            if self.edge > self.watchdog:
                raise AssertionError(f"watchdog: test still running after {self.watchdog} cycles")
            if not self.reset_left and not self.in_reset:
                if self.probes:
                    self._watch_writebacks(self.edge)
                    self._decodes(self.edge)
                else:
                    response = self._port_issue(self.edge)
                    self._watch_writebacks(self.edge)
                    self._port_decode(self.edge, response)
            actions = self.events.pop(self.edge, None)
            if actions:
                for action in actions:
                    action()
            for watcher in list(self.watchers):
                watcher(self.edge)
            if not self.reset_left and not self.in_reset:
                self._watch_writes(self.edge)
            if self.reset_left:
                self._reset_cycle()
                continue
            self._step()

    async def _sample_pushes(self):
        """The push into the response buffer, sampled once the falling edge's deposits have
        settled, so that a watcher's upset of the word in decode shows in it."""
        while True:
            await FallingEdge(self.dut.clk)
            await ReadOnly()
            if self.reset_left or self.in_reset:
                self.pushes.clear()
                continue
            push = self._push()
            if push is not None:
                self.pushes[self.edge + 1] = push

    def _decodes(self, edge):
        """The decode that ended at `edge`, and the issue of the next request in the same cycle,
        which a push in the cycle after `edge` shows."""
        model = self.model
        following = self._push() is not None
        pushed = self.pushes.pop(edge, None)
        if pushed is not None:
            expect = model.next_unseen()
            if expect is None:
                self.fail(f"response {pushed} decoded with no request outstanding")
            problem = model.seen(expect, edge, pushed, following=following)
            if problem:
                self.fail(problem)
        if following:
            expect = model.next_unseen()
            if expect is None:
                self.fail("a request issued with none outstanding")
            model.issued(expect, edge)

    def _port_issue(self, edge):
        """Without probes, a response on the port at `edge` was decoded at `edge`, so its request
        issued at edge - 1. That issue is applied now, one cycle late, and it settles the guess
        of _port_decode() at the decode before. Returns the response, or None."""
        response = self._response() if self._read("rsp_valid") else None

        guess, self.port_guess = self.port_guess, None
        if guess is not None and guess[0] == edge - 1 and guess[3]:
            _, following, issues, _ = guess
            if (response is not None) != issues:
                self.fail(f"the write-back rule of the decode at edge {edge - 1} took {following.request} as "
                          f"{'' if issues else 'not '}issuing in that cycle, and the port shows otherwise; "
                          "only the probes give that issue edge in time")
            self.port_guesses += 1

        if response is not None:
            expect = self.model.next_unseen()
            if expect is None:
                self.fail(f"response {response} decoded with no request outstanding")
            self.model.issued(expect, edge - 1)
            record = self.apb_current
            if record is not None and record.late and record.setup == edge and record.want is None:
                record.want = self.model.reg_read(record.addr)[0]
        return response

    def _port_decode(self, edge, response):
        """The decode at `edge` of a response shown at the port. The model takes the next request
        as issuing at the first edge its take allows. Where a write-back rule of this decode rests
        on that, the guess is kept for _port_issue() to confirm."""
        if response is None:
            return
        model = self.model
        expect = model.next_unseen()
        following = next((item for item in model.queue if item.seen is None and item is not expect), None)
        issues = following is not None and following.taken + 1 <= edge
        register = None
        if expect.request.addr < self.config.words:
            register = model.wb[self.config.bank(expect.request.addr)]
        rests = register is not None and following is not None and register.cancel_by is following \
            and bool(model.regs[CTRL] & CTRL_WB_EN) and any(event[0] == "corrected" for event in expect.events)
        problem = model.seen(expect, edge, response)
        if problem:
            self.fail(problem)
        self.port_guess = (edge, following, issues, rests)

    def _step(self):
        edge = self.edge
        model = self.model
        req_ready = self._read("req_ready")
        rsp_valid = self._read("rsp_valid")
        model.advance(edge)

        # INIT SWEEP
        if model.init_busy and req_ready:
            if self.init_started is None and (model.init_end is None or edge < model.init_end):
                self.fail(f"req_ready is high during the init sweep after reset (INIT_BUSY falls at "
                          f"edge {model.init_end})")
            if self.init_started is not None:
                if edge <= self.init_started:
                    self.fail("req_ready high in the cycle after the INIT_START write")
                model.init_done(edge)
                self.init_ends.append(edge)
                self.init_started = None
        if not model.init_busy and self.release is not None and model.init_end is not None \
                and model.init_end not in self.init_ends and edge >= model.init_end:
            self.init_ends.append(model.init_end)

        # RESPONSE OFFERED
        if rsp_valid:
            rsp = self._response()
            if self.rsp_offered is not None and self.rsp_offered[0] != rsp:
                self.fail(f"response changed from {self.rsp_offered[0]} to {rsp} while offered")
            if self.rsp_offered is None:
                self.rsp_offered = (rsp, edge)
                expect = model.queue[0] if model.queue else None
                if expect is None or expect.seen is None:
                    self.fail(f"response {rsp} offered before its decode")
                if not expect.matches(rsp):
                    self.fail(f"{expect.request} decoded at edge {expect.seen}: offered {rsp}, expected {expect}")
        elif self.rsp_offered is not None:
            self.fail(f"rsp_valid fell with {self.rsp_offered[0]} not taken")

        # INTERRUPT
        # irq_o after this edge follows the model as it stood after the edge before.
        if self.check_irq_pin and self.irq_model is not None:
            got = self._read("irq")
            if got != self.irq_model:
                self.fail(f"irq_o is {got}, the model had {int(self.irq_model)} after the edge before")
        self.irq_model = model.irq

        # APB SETUP, READ SAMPLED
        record = self._apb_setup(edge)

        # RESPONSE TAKEN
        ready = self.sink.ready(edge + 1)
        if not ready and not self.probes:
            self.fail("rsp_ready is held high without probes, because the decode edge is read at the port")
        self._write("rsp_ready", int(ready))
        if rsp_valid and ready:
            expect, problem = model.respond(self.rsp_offered[0], edge + 1)
            if problem:
                self.fail(problem)
            self.rsp_takes.append(edge + 1)
            self.rsp_offered = None
            self.last_activity = edge

        # REQUEST TAKEN
        item = self.host.offer(edge + 1)
        if item is not None:
            request = item.request
            self._write("req_write", int(request.write))
            self._write("req_addr", request.addr)
            self._write("req_wdata", request.wdata)
            self._write("req_strb", request.strb)
            self._write("req_valid", 1)
            if req_ready:
                self.host.taken(edge + 1)
                item.expect = model.take(request, edge + 1)
                self.expects.append(item.expect)
                if request.write and request.addr < self.config.words and self.check_writes:
                    self.write_checks.append(item.expect)
                self.takes.append(edge + 1)
                self.last_activity = edge
        else:
            self._write("req_valid", 0)

        # APB WRITE PERFORMED
        if record is not None and record.write:
            record.error = model.reg_write(record.addr, record.data, record.strb, edge=edge + 1)
            if record.addr & 0xFFC == CTRL and record.data & strobe_mask(record.strb) & CTRL_INIT_START \
                    and self.init_started is None and not record.error and not self._init_was_busy:
                self.init_started = edge + 1

    def _watch_writebacks(self, edge):
        """Tell the model when a write-back reaches the RAM, for words whose repaired bits the
        backdoor knows. Others count as written at their bound."""
        if not any(self.model.wb):
            return
        for bank, register in enumerate(self.model.wb):
            if register is None:
                continue
            if self.model.held_by_drain(edge):
                continue
            if not register.observed:
                clean = self.memory.codeword(register.addr)
                if register.data is not None:
                    clean = self.model.encode(register.data)
                if clean is None:
                    continue
                register.observed = True
                self.wb_clean[bank] = clean
            if self.memory.read(register.addr) == self.wb_clean[bank]:
                self.log.debug("edge %d: write-back of %#06x written", edge, register.addr)
                self.model.writeback_written(bank, edge)
        late = self.model.overdue(edge)
        if late:
            self.fail(f"write-back of {late[0].addr:#06x} loaded at edge {late[0].loaded} is not written "
                      f"within {self.config.wb_bound} cycles")

    def _watch_writes(self, edge):
        """Stored word of every host write against the model's encoding of its data and injected
        flips. The word must show by the edge after the decode, where a partial write stores its
        merged word. A partial write that failed must leave the word as it was."""
        if not self.write_checks:
            return
        model = self.model
        waiting = []
        for expect in self.write_checks:
            addr = expect.request.addr
            if model.word(addr).version != expect.version:
                continue  # a newer write, an init start or a reset took the word over
            want = model.stored_word(addr)
            got = self.memory.read(addr)
            due = expect.seen is not None and edge >= expect.seen + 1
            if expect.error:
                if due and got != want:
                    self.fail(f"{expect.request} failed but changed the stored word to "
                              f"{self._hex(got)}, the model keeps {want:#012x}")
                if not due:
                    waiting.append(expect)
                else:
                    self.writes_checked += 1
            elif got != want:
                if due:
                    self.fail(f"{expect.request} decoded at edge {expect.seen}: stored word {self._hex(got)}, "
                              f"the model's encoding is {want:#012x}")
                waiting.append(expect)
            else:
                self.writes_checked += 1
        self.write_checks = waiting

    @staticmethod
    def _hex(value):
        return "unknown" if value is None else f"{value:#012x}"

    irq_model = None
    _init_was_busy = False

    def _response(self):
        return Response(self._read("rsp_rdata"), self._read("rsp_corrected"), self._read("rsp_error"))

    def _push(self):
        """The response pushed into the buffer at the next edge, or None."""
        if not self.probes:
            raise AssertionError("the response push is an internal net, and this testbench runs without probes")
        handle = self.dut.u_edac.rsp_push
        text = str(handle.value)
        try:
            value = int(text, 2)
        except ValueError:
            self.fail(f"{handle._path} is unknown ({text})")
        if len(text) != PUSH_BITS:
            raise AssertionError(f"{handle._path} has {len(text)} bits, expected {PUSH_BITS}")
        if not value >> PUSH_BITS - 1:
            return None
        return Response(value >> 2 & DATA_MASK, value >> 1 & 1, value & 1)

    def _apb_setup(self, edge):
        """Check the access phase, and return the record of a transfer set up for edge + 1."""
        psel = self._read("apb_psel")
        penable = self._read("apb_penable")
        pready = self._read("apb_pready")
        current = self.apb_current
        if psel and penable:
            if current is None:
                self.fail("APB access phase without a setup phase")
            if current.done is None:
                if not pready:
                    self.fail(f"{current}: PREADY low in the first access cycle")
                current.done = edge + 1
                current.got_error = bool(self._read("apb_pslverr"))
                if current.got_error != current.error:
                    self.fail(f"{current}: PSLVERR {int(current.got_error)}, the model has {int(current.error)}")
                if not current.write:
                    current.got = self._read("apb_prdata")
                    if current.want is not None:
                        if current.got != current.want:
                            self.fail(f"{current}: read {current.got:#010x}, the model had {current.want:#010x}")
                    else:
                        problem = self.model.reg_check(current.addr, current.got)
                        if problem:
                            self.fail(f"{current}: {problem}")
            return None
        if pready:
            self.fail("apb_pready is high outside an access phase")
        if not psel:
            return None
        write = bool(self._read("apb_pwrite"))
        record = ApbRecord(edge + 1, write, self._read("apb_paddr"), self._read("apb_pwdata") if write else 0,
                           self._read("apb_pstrb") if write else 0)
        self.apb_records.append(record)
        self.apb_current = record
        self._init_was_busy = self.model.init_busy
        if not write:
            record.want, record.error = self.model.reg_read(record.addr)
            if not self.probes and record.addr & 0xFFC == WB_CANCELLED and self._cancel_open(edge + 1):
                record.want = None
                record.late = True
        return record

    def _cancel_open(self, edge):
        """Without probes, whether a host write that cancels a write-back can issue at edge - 1,
        which the port shows only at `edge`."""
        expect = self.model.next_unseen()
        return expect is not None and bool(expect.cancels) and expect.taken + 1 <= edge - 1

    # TRAFFIC

    def send(self, request, delay=0, at=None, label=None):
        """Queue a request at the driver, offered from edge `at` on if given. Returns its HostItem,
        whose `expect` is set once taken."""
        item = HostItem(request, delay=delay, not_before=at, label=label)
        self.host.queue.append(item)
        return item

    def scrub_seen(self, addr, edge=None):
        """Apply to the model a scrub read of `addr` that the test knows has happened, decoded at
        `edge` (now by default), and then any write-back of it that the RAM already shows."""
        self.model.scrub_read(addr, self.edge if edge is None else edge)
        self._watch_writebacks(self.edge)

    def behind_writeback(self, addr, late, lead=5, trail=6):
        """Queue a read of `addr`, which must hold a single-bit error, among back-to-back reads of
        other words of its bank, and `late` (a request to `addr`) `lead` cycles after it. Host
        requests go before a write-back that does not starve, so the write-back of `addr` still
        waits when `late` issues, and the backdoor checks that. Returns (read item, late item,
        edge at which `late` is taken)."""
        config = self.config
        if self.model.regs[CTRL] & (CTRL_WB_EN | CTRL_SCRUB_EN) != CTRL_WB_EN:
            raise ValueError("the write-back must be enabled and the scrubber stopped")
        if late.addr != addr or lead < 3:
            raise ValueError(f"{late} must go to {addr:#06x} at least three cycles after the read, "
                             "once the write-back is loaded")
        bank = config.bank(addr)
        others = [config.address(bank, index) for index in range(config.bank_words)
                  if config.address(bank, index) != addr]
        if len(others) < lead + trail:
            raise ValueError(f"bank {bank} has too few words to keep it busy")

        start = self.edge + 3
        taken = start + lead
        read = self.send(Request(False, addr), at=start, label="read with a write-back")
        item = None
        for offset, other in zip(range(1, lead + trail + 1), others):
            if offset == lead:
                item = self.send(late, at=taken, label="behind the write-back")
            self.send(Request(False, other), at=start + offset + (offset >= lead))
        repaired = self.memory.codeword(addr)
        if repaired is None:
            raise ValueError(f"{addr:#06x} holds no backdoor flip")

        def check():
            if read.taken != start or item.taken != taken:
                self.fail(f"read of {addr:#06x} taken at edge {read.taken} and {late} at {item.taken}, "
                          f"offered for edges {start} and {taken}")
            if self.memory.read(addr) == repaired:
                self.fail(f"write-back of {addr:#06x} written by edge {taken}, while host reads of bank "
                          f"{bank} issued in every cycle")

        self.at(taken, check)
        return read, item, taken

    def backpressure(self, rsp_ready=None, req_gap=None):
        """Chance that rsp_ready is high in a cycle, chance of an idle cycle before a request."""
        if rsp_ready is not None:
            if rsp_ready < 1.0 and not self.probes:
                raise ValueError("without probes the response port is held ready")
            self.sink.ready_prob = rsp_ready
        if req_gap is not None:
            self.host.gap = req_gap

    # REGISTERS

    async def write(self, addr, data, strb=0xF):
        """APB write. The loop applies it to the model at the edge the controller performs it."""
        error = self.model.reg_read(addr)[1]
        await self.apb.write(addr, data, strb=strb, error_expected=error)
        return error

    async def read(self, addr):
        """APB read, checked by the loop against the model. Returns the value read."""
        error = self.model.reg_read(addr)[1]
        count = len(self.apb_records)
        data = await self.apb.read(addr, error_expected=error)
        value = int.from_bytes(data, "little")
        records = [record for record in self.apb_records[count:] if not record.write]
        if records and records[-1].got is not None and records[-1].got != value:
            self.fail(f"APB host read {value:#x}, the loop saw {records[-1].got:#x}")
        return value

    def write_at(self, edge, addr, data, strb=0xF):
        """Queue an APB write so that the controller performs it at rising edge `edge`."""
        error = self.model.reg_read(addr)[1]
        self.at(edge - 2, lambda: self.apb.write_nowait(addr, data, strb=strb, error_expected=error))

    def read_at(self, edge, addr):
        """Queue an APB read so that the controller samples the register at rising edge `edge`."""
        self.at(edge - 2, lambda: self.apb.read_nowait(addr, error_expected=self.model.reg_read(addr)[1]))

    async def check_registers(self, addresses):
        for addr in addresses:
            await self.read(addr)

    async def check_counters(self):
        """Every counter, ERROR_LOG, IRQ_STATUS and STATUS against the model."""
        for addr in (*COUNTERS, ERROR_LOG, IRQ_STATUS, STATUS):
            await self.read(addr)

    async def check_irq(self):
        """irq_o against the model, once every event is two cycles past."""
        await self.cycles(3)
        got = self._read("irq")
        if got != self.model.irq:
            self.fail(f"irq_o is {got}, the model has {int(self.model.irq)}")

    # TIMING

    async def cycles(self, count):
        await ClockCycles(self.dut.clk, count)

    async def until(self, condition, limit=100_000, step=1):
        start = self.edge
        while not condition():
            await ClockCycles(self.dut.clk, step)
            if self.edge - start > limit:
                self.fail(f"condition not met after {limit} cycles")

    async def until_edge(self, edge):
        """Return in the falling edge after rising edge `edge - 1`, so that inputs can still be
        driven for `edge`."""
        if edge - 1 < self.edge:
            raise ValueError(f"edge {edge} too close (now {self.edge})")
        while self.edge < edge - 1:
            await FallingEdge(self.dut.clk)

    def busy(self):
        return self.host.busy or bool(self.model.queue)

    async def drain(self, quiet=8, stuck=2000):
        """Wait until every queued request is answered and taken, then `quiet` cycles more."""
        start = self.edge
        self.last_activity = max(self.last_activity, start)
        while self.busy():
            await ClockCycles(self.dut.clk, 1)
            if self.edge - self.last_activity > stuck:
                self.fail(f"traffic stuck for {stuck} cycles: host {self.host.busy}, "
                          f"{len(self.model.queue)} responses outstanding, first {self.model.queue[0] if self.model.queue else None}")
        await self.cycles(quiet)
        return self.edge - start

    async def settle(self):
        """Drain and wait until every write-back is written, then tell the model."""
        await self.drain()
        await self.cycles(self.config.wb_bound + 2)
        self.model.settle(self.edge)

    async def finish(self):
        """Drain, let write-backs settle, and check every counter and the interrupt."""
        await self.settle()
        await self.check_counters()
        await self.check_irq()
        stats = self.latency_stats()
        self.log.info("finished: %d requests, %d stored words of host writes checked, %s", len(self.expects),
                      self.writes_checked, stats)
        if not self.probes:
            self.log.info("%d write-back decisions rested on the issue edge the model took, each confirmed a "
                          "cycle later at the port", self.port_guesses)
        return stats

    def check_memory(self, addresses=None):
        """Every stored word (or those of `addresses`) against the model, through the backdoor: the
        39 stored bits where the model knows the code, else the data bits with the flips applied."""
        wrong = []
        for addr in range(self.config.words) if addresses is None else addresses:
            stored = self.memory.read(addr)
            word = self.model.word(addr)
            if self.model.code is not None:
                want = self.model.stored_word(addr)
                mask = CODE_MASK
            else:
                want = (word.data ^ word.flips) & DATA_MASK
                mask = DATA_MASK
            if stored is None or stored & mask != want:
                wrong.append((addr, stored, want))
        if wrong:
            shown = ", ".join(f"{addr:#06x}: {self._hex(stored)} not {want:#012x}"
                              for addr, stored, want in wrong[:6])
            self.fail(f"{len(wrong)} stored words differ from the model: {shown}")

    async def poll(self, addr, cycles, samples=None):
        """Read `addr` back to back for `cycles` cycles. Returns [(edge sampled, value)], appended
        to `samples` if given."""
        samples = [] if samples is None else samples
        end = self.edge + cycles
        while self.edge < end:
            value = await self.read(addr)
            samples.append((self.apb_records[-1].setup, value))
        return samples

    # PROBES

    def latency(self, expect):
        """Edges from the take to the first edge at which the response could be taken."""
        return None if expect.seen is None else expect.seen + 1 - expect.taken

    def latency_stats(self, expects=None):
        values = [self.latency(expect) for expect in (expects or self.expects) if expect.seen is not None]
        if not values:
            return {}
        return {"min": min(values), "max": max(values), "mean": round(sum(values) / len(values), 2)}

    def throughput(self, first, last):
        """Requests taken per cycle between edges `first` and `last`, both included."""
        return sum(first <= edge <= last for edge in self.takes) / (last - first + 1)

    def register_name(self, addr):
        return REGISTER_NAMES.get(addr & 0xFFC, f"{addr:#05x}")


def value_steps(samples, first=0):
    """Changes of a polled value: (first possible edge, last possible edge, new value) of each.
    A read at edge e returns the value before e, so a change seen between reads at edges a and
    b happened at an edge from a to b - 1."""
    chosen = [sample for sample in samples if sample[0] >= first]
    return [(edge_before, edge_after - 1, after) for (edge_before, before), (edge_after, after)
            in zip(chosen, chosen[1:]) if after != before]
