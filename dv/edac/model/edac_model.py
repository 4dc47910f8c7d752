from collections import deque
from dataclasses import dataclass, field

from edac_code import (
    CHECK_BITS, CHECK_MASK, CLEAN, CODE_MASK, DATA_BITS, DATA_MASK, DOUBLE, SINGLE, UNKNOWN, design_code, error_class,
)

# SIZES
ADDR_BITS = 16
COUNT_MAX = 0xFFFF
RSP_ENTRIES = 4
REQ_ENTRIES = 2
FULL_STRB = 0xF

# REGISTER OFFSETS
ID = 0x000
CTRL = 0x004
STATUS = 0x008
BUILD = 0x00C
SCRUB_PERIOD = 0x010
SCRUB_POSITION = 0x014
ERROR_LOG = 0x018
INJECT_DATA = 0x01C
INJECT_CHECK = 0x020
INJECT_ARM = 0x024
IRQ_STATUS = 0x028
IRQ_ENABLE = 0x02C
SWEEPS = 0x040
CORRECTED_HOST = 0x044
CORRECTED_SCRUB = 0x048
UNCORRECTABLE = 0x04C
WB_WRITTEN = 0x050
WB_SKIPPED = 0x054
WB_CANCELLED = 0x058
PARITY_ERRORS = 0x05C
DISAGREE_0 = 0x060
DISAGREE_1 = 0x064
DISAGREE_2 = 0x068

ID_VALUE = 0x5745_4301

# FIELDS
CTRL_SCRUB_EN = 1 << 0
CTRL_WB_EN = 1 << 1
CTRL_INIT_START = 1 << 8
CTRL_MASK = CTRL_SCRUB_EN | CTRL_WB_EN
STATUS_INIT_BUSY = 1 << 0
STATUS_LOG_VALID = 1 << 1
STATUS_WB_SHIFT = 4
LOG_ADDR_MASK = 0xFFFF
LOG_DOUBLE = 1 << 16
LOG_SCRUB = 1 << 17
LOG_PARTIAL = 1 << 18
LOG_VALID = 1 << 31
PERIOD_MASK = 0xFFFF
POSITION_MASK = 0xFFFF
BUILD_TMR = 1 << 24

# INTERRUPT BITS
IRQ_DISAGREE = 0
IRQ_PARITY = 1
IRQ_CORRECTED = 2
IRQ_UNCORRECTABLE = 3
IRQ_INIT_DONE = 4
IRQ_MASK = 0x1F

# REGISTER KINDS
RO, RW, W1C, WC, LOG = "RO", "RW", "W1C", "W clears", "RO, W clears"

COUNTERS = (SWEEPS, CORRECTED_HOST, CORRECTED_SCRUB, UNCORRECTABLE, WB_WRITTEN, WB_SKIPPED, WB_CANCELLED,
            PARITY_ERRORS, DISAGREE_0, DISAGREE_1, DISAGREE_2)
DISAGREE = (DISAGREE_0, DISAGREE_1, DISAGREE_2)

# offset: (name, access, reset value or None where the build decides, mask of defined bits)
REGISTERS = {
    ID: ("ID", RO, ID_VALUE, 0xFFFF_FFFF),
    CTRL: ("CTRL", RW, 0x3, CTRL_MASK),
    STATUS: ("STATUS", RO, None, 0xF3),
    BUILD: ("BUILD", RO, None, 0x1FF_FFFF),
    SCRUB_PERIOD: ("SCRUB_PERIOD", RW, 1024, PERIOD_MASK),
    SCRUB_POSITION: ("SCRUB_POSITION", RO, 0, POSITION_MASK),
    ERROR_LOG: ("ERROR_LOG", LOG, 0, LOG_VALID | LOG_PARTIAL | LOG_SCRUB | LOG_DOUBLE | LOG_ADDR_MASK),
    INJECT_DATA: ("INJECT_DATA", RW, 0, DATA_MASK),
    INJECT_CHECK: ("INJECT_CHECK", RW, 0, CHECK_MASK),
    INJECT_ARM: ("INJECT_ARM", RW, 0, 0x1),
    IRQ_STATUS: ("IRQ_STATUS", W1C, 0, IRQ_MASK),
    IRQ_ENABLE: ("IRQ_ENABLE", RW, 0, IRQ_MASK),
    SWEEPS: ("SWEEPS", WC, 0, COUNT_MAX),
    CORRECTED_HOST: ("CORRECTED_HOST", WC, 0, COUNT_MAX),
    CORRECTED_SCRUB: ("CORRECTED_SCRUB", WC, 0, COUNT_MAX),
    UNCORRECTABLE: ("UNCORRECTABLE", WC, 0, COUNT_MAX),
    WB_WRITTEN: ("WB_WRITTEN", WC, 0, COUNT_MAX),
    WB_SKIPPED: ("WB_SKIPPED", WC, 0, COUNT_MAX),
    WB_CANCELLED: ("WB_CANCELLED", WC, 0, COUNT_MAX),
    PARITY_ERRORS: ("PARITY_ERRORS", WC, 0, COUNT_MAX),
    DISAGREE_0: ("DISAGREE_0", WC, 0, COUNT_MAX),
    DISAGREE_1: ("DISAGREE_1", WC, 0, COUNT_MAX),
    DISAGREE_2: ("DISAGREE_2", WC, 0, COUNT_MAX),
}
REGISTER_NAMES = {addr: spec[0] for addr, spec in REGISTERS.items()}
REGISTER_BY_NAME = {name: addr for addr, name in REGISTER_NAMES.items()}
WRITABLE = tuple(addr for addr, spec in REGISTERS.items() if spec[1] in (RW, W1C, WC, LOG))

DESIGN_CODE = design_code()


class ModelError(AssertionError):
    """The design did something the specification does not allow."""


class Undetermined(ValueError):
    """The model cannot tell what the design must do, e.g. three flipped bits in a model built without
    the check matrix."""


@dataclass(frozen=True)
class EdacConfig:
    banks: int = 2
    bank_words: int = 2048
    scrub_starve: int = 64
    scrub_period_reset: int = 1024
    tmr: bool = True

    def __post_init__(self):
        if self.banks not in (1, 2, 4):
            raise ValueError(f"{self.banks} banks")
        if self.bank_words & (self.bank_words - 1) or self.bank_words < 2:
            raise ValueError(f"{self.bank_words} words a bank is not a power of two")

    @property
    def words(self):
        return self.banks * self.bank_words

    @property
    def wb_bound(self):
        """Cycles within which a loaded write-back is written, with the init sweep idle."""
        return self.scrub_starve + 3

    def bank(self, addr):
        return addr % self.banks

    def index(self, addr):
        return addr // self.banks

    def address(self, bank, index):
        return index * self.banks + bank

    @property
    def build_value(self):
        return (self.banks | (self.bank_words.bit_length() - 1) << 8 | (self.scrub_starve & 0xFF) << 16
                | int(self.tmr) << 24)


@dataclass(frozen=True)
class Request:
    write: bool
    addr: int
    wdata: int = 0
    strb: int = FULL_STRB

    @property
    def kind(self):
        if not self.write:
            return "read"
        return "write" if self.strb == FULL_STRB else "partial"

    def __str__(self):
        if self.write:
            return f"{self.kind} {self.addr:#06x} = {self.wdata:#010x}/{self.strb:x}"
        return f"read {self.addr:#06x}"


@dataclass(frozen=True)
class Response:
    rdata: int
    corrected: int
    error: int

    def __str__(self):
        return f"rdata {self.rdata:#010x} corrected {self.corrected} error {self.error}"


def strobe_mask(strb):
    return sum(0xFF << 8 * lane for lane in range(4) if strb >> lane & 1)


@dataclass
class Word:
    data: int = 0
    flips: int = 0     # stored bits flipped since the codeword was written, {check, data}
    version: int = 0   # host writes and init sweeps so far


@dataclass
class WriteBack:
    addr: int
    version: int
    loaded: int        # edge at which the register was loaded (decode edge, or the first edge it was seen)
    state: str = "waiting"  # then "written", "cancelled", or "dropped" where written or cancelled is open
    observed: bool = False  # the testbench reports its write, so the bound does not write it
    data: int = None   # corrected data it writes, where the model knows the code
    ended: int = None  # edge at which it was written or cancelled, where known
    cancel_by: object = None  # Expect of a host write to the word, taken but not yet issued


@dataclass
class Expect:
    """One host request from its take to its response."""
    request: Request
    taken: int                      # edge at which the request was taken
    rdata: int = 0
    corrected: object = 0           # 0, 1, or None while a waiting write-back leaves it open
    error: int = 0
    events: list = field(default_factory=list)
    marked: bool = False
    version: int = 0
    read_version: int = None        # version of the word as read, for reads and partial writes
    pending_wb: WriteBack = None    # the write-back the open corrected flag depends on
    cancels: list = field(default_factory=list)  # write-backs this host write cancels as it issues
    seen: int = None                # edge of the decode, as the monitor saw it
    taken_rsp: int = None           # edge at which the host took the response

    def matches(self, rsp):
        corrected_ok = self.corrected is None or rsp.corrected == self.corrected
        return rsp.rdata == self.rdata and rsp.error == self.error and corrected_ok

    def __str__(self):
        corrected = "0 or 1" if self.corrected is None else self.corrected
        return f"{self.request} taken at edge {self.taken}: rdata {self.rdata:#010x} corrected {corrected} error {self.error}"


class EdacModel:
    """Transaction-level model of the payload EDAC controller.

    Host requests are evaluated on the stored words in the order they are taken, which is the
    order they issue. Their effects on counters, the log, the interrupt and the write-back
    registers are applied later, at the decode edge the testbench reports through seen(). A
    write-back is loaded at that edge. A host write cancels it in the write's issue cycle, the
    cycle before the write's decode. Where the testbench reports the write of a write-back
    (observed), every write-back rule is judged at its edge. Otherwise the write-back counts as
    written ScrubStarve + 3 cycles later at the latest, and before then the model leaves open
    what depends on it (the corrected flag of a read of the same word, and whether a host write
    or an init start dropped it).

    Stored words are judged by the design's check matrix, so any pattern of flips has an exact
    outcome. A model built with code=None judges by the number of flips instead and leaves three
    or more undetermined.

    The scrub position and the sweep count are not predicted: SCRUB_POSITION and SWEEPS read
    as None, and the scrub tests bound them. scrub_read() applies the effect of one scrub read
    for tests that know when it happened.
    """

    def __init__(self, config=EdacConfig(), code=DESIGN_CODE):
        self.config = config
        self.code = code
        self.memory = {}
        self.reset()

    # RESET AND INIT

    def reset(self):
        """Registers to their reset values, requests and responses dropped. The init sweep that
        follows clears the memory, so the model clears it at once."""
        self.regs = {addr: spec[2] for addr, spec in REGISTERS.items() if spec[1] in (RW,)}
        self.regs[SCRUB_PERIOD] = self.config.scrub_period_reset
        self.counters = {addr: 0 for addr in COUNTERS}
        self.irq_status = 0
        self.log = 0
        self.wb = [None] * self.config.banks
        self.recent = [[] for _ in range(self.config.banks)]
        self.writers = {}      # (word, version): Expect of the host write that made that version
        self.either = 0        # write-backs written or cancelled, which of the two is open
        self.uncertain = []    # what the model assumed where the timing could go two ways
        self.queue = deque()
        self._clear_memory()
        self.init_busy = True
        self.init_end = None   # edge at which INIT_BUSY falls, once known
        self.sweep_pending = False
        self.init_start = None  # edge of the software start whose drain has not ended
        self.last_decode = None

    def _clear_memory(self):
        for word in self.memory.values():
            word.version += 1
        self.memory = {addr: Word(0, 0, word.version) for addr, word in self.memory.items()}

    def release(self, edge):
        """rst_ni is high from rising edge `edge` on."""
        self.init_end = edge + self.config.bank_words - 1

    def ready_edge(self):
        """First edge at which a request can be taken after the reset sweep."""
        return None if self.init_end is None else self.init_end + 1

    def init_done(self, edge):
        """The init sweep wrote its last word at `edge`."""
        if not self.init_busy:
            raise ModelError(f"edge {edge}: init sweep ended, but none was running")
        self._drain_end()
        self.init_busy = False
        self.init_end = edge
        self.sweep_pending = False
        self.irq_status |= 1 << IRQ_INIT_DONE

    def _init_start(self, edge):
        if self.init_busy:
            return
        self.init_busy = True
        self.init_end = None
        self.sweep_pending = True
        self.init_start = edge
        if edge is not None:
            self.advance(edge)

    def _drain_end(self):
        """Edge d + 1: every write-back register emptied and counted, then the sweep's words."""
        if not self.sweep_pending:
            return
        for bank, register in enumerate(self.wb):
            if register is None:
                continue
            if register.observed:
                self.count(WB_CANCELLED)
            else:
                self.either += 1  # it may have been written before the start
            register.state = "cancelled" if register.observed else "dropped"
            self.wb[bank] = None
        self.init_start = None
        self._clear_memory()

    def _drain_open(self):
        return self.sweep_pending and self.init_start is not None and any(self.wb_waiting())

    def held_by_drain(self, edge):
        """Write-backs wait for the drain's end: none is written after the start's setup cycle."""
        return self.sweep_pending and self.init_start is not None and edge > self.init_start

    def advance(self, edge):
        """Move the model to `edge`: write-backs past their bound are written, the drain and the
        reset sweep end."""
        if self.sweep_pending and self.init_start is not None and not any(item.seen is None for item in self.queue) \
                and edge >= max(self.init_start, self.last_decode or 0) + 2:
            self._drain_end()
        if self.init_busy and not self.sweep_pending and self.init_end is not None and edge >= self.init_end:
            self.init_done(self.init_end)
        for bank, register in enumerate(self.wb):
            if register is None or register.observed or edge <= register.loaded + self.config.wb_bound:
                continue
            if self.sweep_pending and self.init_start is not None \
                    and register.loaded + self.config.wb_bound >= self.init_start:
                continue
            self._wb_written(bank)

    def writeback_written(self, bank, edge):
        """The testbench saw the write-back register of `bank` written at `edge`."""
        register = self.wb[bank]
        if register is None:
            raise ModelError(f"edge {edge}: a write-back written in bank {bank}, where the model holds none")
        if self.held_by_drain(edge):
            raise ModelError(f"edge {edge}: write-back of {register.addr:#06x} written after the init start at "
                             f"edge {self.init_start}")
        self._wb_written(bank, edge)

    def overdue(self, edge):
        """Observed write-backs still waiting past their bound at `edge`."""
        return [register for register in self.wb if register is not None and register.observed
                and edge > register.loaded + self.config.wb_bound and not self.sweep_pending]

    def _wb_written(self, bank, edge=None):
        register = self.wb[bank]
        word = self.word(register.addr)
        if word.version != register.version:
            # the host write that takes the word over was taken but has not issued
            if register.cancel_by is None:
                raise ModelError(f"write-back of {register.addr:#06x} outlived a newer write")
            register.cancel_by.cancels.remove(register)
        else:
            if register.data is not None:
                word.data = register.data
            word.flips = 0
        self.count(WB_WRITTEN)
        register.state = "written"
        register.ended = edge
        self.wb[bank] = None

    def _wb_cancelled(self, register, edge):
        """A host write issued in the cycle that ends at `edge` while `register` waited."""
        bank = self.config.bank(register.addr)
        if self.wb[bank] is register:
            self.wb[bank] = None
        if register.cancel_by is not None and register in register.cancel_by.cancels:
            register.cancel_by.cancels.remove(register)
        register.ended = edge
        if register.observed:
            register.state = "cancelled"
            self.count(WB_CANCELLED)
        else:
            register.state = "dropped"  # it may have been written before
            self.either += 1

    def _load(self, bank, register):
        self.wb[bank] = register
        self.recent[bank] = self.recent[bank][-3:] + [register]

    def settle(self, edge):
        """Every waiting write-back that the testbench does not observe has been written by now
        (the testbench waited the bound)."""
        self.advance(edge + self.config.wb_bound + 1)

    # MEMORY

    def word(self, addr):
        return self.memory.setdefault(addr, Word())

    def flip(self, addr, mask):
        """A backdoor flip of stored bits {check, data} of `addr`."""
        self.word(addr).flips ^= mask & CODE_MASK

    def state(self, addr):
        """(data bits a read returns, error state) of the stored word."""
        word = self.word(addr)
        if self.code is not None:
            stored = self.code.encode(word.data) ^ word.flips
            data, state, _ = self.code.decode(stored)
            return data, state
        state = error_class(word.flips)
        if state == UNKNOWN:
            raise Undetermined(f"{addr:#06x} has {bin(word.flips).count('1')} flipped bits and the check "
                               "matrix is not known to the model")
        data = word.data ^ (word.flips & DATA_MASK) if state == DOUBLE else word.data
        return data, state

    def encode(self, data):
        if self.code is None:
            raise Undetermined("the check matrix is not known to the model")
        return self.code.encode(data)

    def stored_word(self, addr):
        """The 39 stored bits, where the code is known."""
        if self.code is None:
            raise Undetermined("the check matrix is not known to the model")
        word = self.word(addr)
        return self.code.encode(word.data) ^ word.flips

    # HOST REQUESTS

    def take(self, request, edge):
        """A request taken at rising edge `edge`. Returns its Expect, queued for the response."""
        config = self.config
        expect = Expect(request, edge)
        self.queue.append(expect)
        if request.addr >= config.words:
            expect.error = 1
            return expect

        word = self.word(request.addr)
        mask = 0
        if request.write and self.regs[INJECT_ARM] & 1:
            expect.marked = True
            self.regs[INJECT_ARM] = 0
            mask = (self.regs[INJECT_CHECK] & CHECK_MASK) << DATA_BITS | self.regs[INJECT_DATA] & DATA_MASK

        self.advance(edge)
        register = self.wb[config.bank(request.addr)]
        waiting = register if register is not None and register.addr == request.addr and \
            register.version == word.version else None
        # an earlier read of the word, not decoded yet, may still load a write-back that is
        # written before this request issues
        earlier = any(item.request.addr == request.addr and item.version == word.version and item.seen is None
                      and any(event[0] == "corrected" for event in item.events) for item in self.queue)

        if request.kind == "write":
            self._host_write(expect, request.addr, request.wdata, mask, waiting)
            return expect

        data, state = self.state(request.addr)
        expect.version = expect.read_version = word.version
        if request.kind == "read":
            if state == CLEAN:
                expect.rdata = data
            elif state == SINGLE:
                expect.rdata = data
                expect.corrected = None if waiting or earlier else 1
                expect.pending_wb = waiting
                expect.events = [("corrected", request.addr)]
            else:
                expect.rdata = data
                expect.error = 1
                expect.events = [("uncorrectable", request.addr, 0)]
            return expect

        # partial write
        if state == DOUBLE:
            expect.error = 1
            expect.events = [("uncorrectable", request.addr, LOG_PARTIAL)]
            return expect
        if state == SINGLE:
            expect.corrected = None if waiting or earlier else 1
            expect.pending_wb = waiting
            expect.events = [("partial corrected",)]
        lanes = strobe_mask(request.strb)
        merged = data & ~lanes | request.wdata & lanes
        self._host_write(expect, request.addr, merged, mask, waiting)
        return expect

    def _host_write(self, expect, addr, data, mask, waiting):
        """The new word of a host write. A waiting write-back of the word is cancelled when the
        write issues, which the model learns at the write's decode."""
        word = self.word(addr)
        if waiting is not None and waiting.cancel_by is None:
            waiting.cancel_by = expect
            expect.cancels.append(waiting)
        word.data = data & DATA_MASK
        word.flips = mask
        word.version += 1
        expect.version = word.version
        self.writers[addr, word.version] = expect

    def _following(self, expect, edge, following):
        """The request after `expect` in order, and whether it issues in the decode cycle of
        `expect` that ends at `edge`. `following` is what the testbench saw (its decode at edge +
        1), None to take the request as issuing at the first edge its take allows."""
        items = list(self.queue)
        index = next((index for index, item in enumerate(items) if item is expect), None)
        after = items[index + 1] if index is not None and index + 1 < len(items) else None
        if after is None:
            return None, False
        if following is None:
            following = after.taken + 1 <= edge
        return after, bool(following)

    def _repeat_of(self, expect, edge):
        """The write-back of the word of `expect` that had not ended when the word was read, loaded
        before the decode at `edge`, or None."""
        addr = expect.request.addr
        for register in reversed(self.recent[self.config.bank(addr)]):
            if register.addr != addr or register.version != expect.read_version or register.loaded >= edge:
                continue
            if register.ended is not None and register.ended < expect.taken:
                continue
            return register
        return expect.pending_wb

    def issued(self, expect, edge):
        """`expect` issued in the cycle that ends at `edge`. A host write cancels the write-backs of
        its word that still wait."""
        self.advance(edge)
        for waiting in list(expect.cancels):
            self._wb_cancelled(waiting, edge)

    def seen(self, expect, edge, rsp, following=None):
        """The response of `expect`, decoded at `edge`, with `following` as in _following().
        Returns a text for a mismatch, else None."""
        if not any(item is expect for item in self.queue):
            raise ValueError("response of a request the model does not hold")
        expect.seen = edge
        self.last_decode = edge
        self.advance(edge)

        # A read of a word whose write-back waits tells by its corrected flag whether the
        # write-back was written before it.
        register = self._repeat_of(expect, edge) if expect.request.addr < self.config.words else None
        if expect.corrected is None and register is None:
            expect.corrected = 1
        if expect.corrected is None:
            if register.state == "written" and register.ended is not None:
                # the read reads the word one edge before its decode
                expect.corrected = int(register.ended >= edge)
            elif register.state == "written":
                expect.corrected = 0
            elif register.state in ("waiting", "cancelled") and (register.observed or rsp.corrected):
                expect.corrected = 1
            elif register.state == "waiting":
                self._wb_written(self.config.bank(register.addr))
                expect.corrected = 0
            elif register.state == "dropped" and rsp.corrected == 0 and self.either:
                self.either -= 1
                self.count(WB_WRITTEN)
                register.state = "written"
                expect.corrected = 0
            else:
                expect.corrected = rsp.corrected
        if not expect.matches(rsp):
            return f"{expect.request} taken at edge {expect.taken}: got {rsp}, expected {expect}"

        # issued one edge before its decode, where the testbench did not report it
        for waiting in list(expect.cancels):
            self._wb_cancelled(waiting, edge - 1)

        for event in expect.events:
            self._event(event, expect, edge, register, following)
        return None

    def _event(self, event, expect, edge, register, following):
        kind = event[0]
        if kind == "partial corrected":
            if expect.corrected:
                self.count(CORRECTED_HOST)
        elif kind == "corrected":
            if expect.corrected == 0:
                return  # the write-back was written before the read
            addr = event[1]
            self.count(CORRECTED_HOST)
            self.set_log(addr)
            self.irq_status |= 1 << IRQ_CORRECTED
            if self.regs[CTRL] & CTRL_WB_EN:
                if register is not None:
                    return  # the same word as the write-back waiting as the decode cycle starts
                after, issues = self._following(expect, edge, following)
                self._load_wb(addr, expect.read_version, edge, after if issues else None, expect.rdata)
        elif kind == "uncorrectable":
            self.count(UNCORRECTABLE)
            self.set_log(event[1] | LOG_DOUBLE | event[2])
            self.irq_status |= 1 << IRQ_UNCORRECTABLE

    def _load_wb(self, addr, version, edge, issuing=None, data=None):
        """A correction of `addr` to `data` as read at `version`, decoded at `edge`, with `issuing`
        the request that issues in the decode cycle, if any."""
        bank = self.config.bank(addr)
        word = self.word(addr)
        register = self.wb[bank]
        if register is not None and register.addr == addr and register.version == version:
            return
        if register is not None and register.cancel_by is not None and register.cancel_by is issuing:
            self._wb_cancelled(register, edge)
            register = None
        if register is not None:
            if not register.observed and edge <= register.loaded + self.config.wb_bound:
                self.uncertain.append(f"edge {edge}: correction of {addr:#06x} met the write-back of "
                                      f"{register.addr:#06x} loaded at {register.loaded}, taken as skipped")
            self.count(WB_SKIPPED)
            return
        loaded = WriteBack(addr, version, edge, data=data if self.code is not None else None)
        if word.version != version:
            writer = self.writers.get((addr, version + 1))
            if writer is None or writer is issuing:
                self.count(WB_CANCELLED)
                loaded.state, loaded.ended = "cancelled", edge
                return
            loaded.cancel_by = writer
            writer.cancels.append(loaded)
        self._load(bank, loaded)

    def scrub_read(self, addr, edge):
        """Effect of a scrub read of `addr` decoded at `edge`."""
        self.advance(edge)
        _, state = self.state(addr)
        if state == SINGLE:
            self.count(CORRECTED_SCRUB)
            self._load_wb(addr, self.word(addr).version, edge, data=self.state(addr)[0])
        elif state == DOUBLE:
            self.count(UNCORRECTABLE)
            self.set_log(addr | LOG_DOUBLE | LOG_SCRUB)
            self.irq_status |= 1 << IRQ_UNCORRECTABLE

    def respond(self, rsp, edge):
        """The host took a response at `edge`. Returns (Expect, mismatch text or None)."""
        if not self.queue:
            return None, f"edge {edge}: response {rsp} with no request outstanding"
        expect = self.queue[0]
        problem = None
        if expect.seen is None:
            problem = self.seen(expect, edge - 1, rsp)
        elif not expect.matches(rsp):
            problem = f"{expect.request}: response changed to {rsp} while offered, expected {expect}"
        self.queue.popleft()
        expect.taken_rsp = edge
        return expect, problem

    def next_unseen(self):
        return next((expect for expect in self.queue if expect.seen is None), None)

    @property
    def outstanding(self):
        return len(self.queue)

    # REGISTERS

    def count(self, addr, amount=1):
        self.counters[addr] = min(self.counters[addr] + amount, COUNT_MAX)

    def preload(self, addr, value):
        """A counter set through the backdoor."""
        self.counters[addr] = value & COUNT_MAX

    def clear_met(self, addr, events=1):
        """A clear of counter `addr` performed in the cycle of `events` of its events. The clear goes
        first, so the counter holds the events."""
        self.counters[addr] = min(events, COUNT_MAX)

    def register_upset(self, addr):
        """A failed parity check of CTRL or SCRUB_PERIOD: counted, and the reset value reloaded."""
        if addr not in (CTRL, SCRUB_PERIOD):
            raise ValueError(f"{addr:#05x} carries no parity bit")
        self.parity_error()
        self.regs[addr] = self.config.scrub_period_reset if addr == SCRUB_PERIOD else REGISTERS[CTRL][2]

    def disagree(self, replica):
        """A cycle in which replica `replica` (0 to 2) of some TMR register disagreed."""
        if self.config.tmr:
            self.count(DISAGREE[replica])
            self.irq_status |= 1 << IRQ_DISAGREE

    def parity_error(self, count=1):
        """`count` failed checks of protected registers or held write data in one cycle."""
        self.count(PARITY_ERRORS, count)
        self.irq_status |= 1 << IRQ_PARITY

    def set_log(self, value):
        if not self.log & LOG_VALID:
            self.log = value | LOG_VALID

    @property
    def irq(self):
        return bool(self.irq_status & self.regs[IRQ_ENABLE])

    def wb_waiting(self):
        return [register is not None for register in self.wb]

    def reg_read(self, addr):
        """(value, PSLVERR) of a read. The value is None where the model leaves it open."""
        addr &= 0xFFC
        if addr not in REGISTERS:
            return 0, True
        if addr == ID:
            return ID_VALUE, False
        if addr == BUILD:
            return self.config.build_value, False
        if addr == STATUS:
            if any(self.wb_waiting()):
                return None, False
            return int(self.init_busy) | bool(self.log & LOG_VALID) << 1, False
        if addr == SCRUB_POSITION:
            return None, False
        if addr == ERROR_LOG:
            return self.log, False
        if addr == IRQ_STATUS:
            return self.irq_status, False
        if addr in COUNTERS:
            if addr == SWEEPS:
                return None, False
            if addr in DISAGREE and not self.config.tmr:
                return 0, False
            if addr in (WB_WRITTEN, WB_CANCELLED) and self.either:
                return None, False
            if addr == WB_CANCELLED and self._drain_open():
                return None, False
            return self.counters[addr], False
        return self.regs[addr], False

    def reg_check(self, addr, got):
        """Check a read value, settling what the model left open. Returns a mismatch text or None."""
        addr &= 0xFFC
        want, _ = self.reg_read(addr)
        name = REGISTER_NAMES.get(addr, f"{addr:#05x}")
        if want is not None:
            return None if got == want else f"{name} reads {got:#x}, the model has {want:#x}"
        if addr == STATUS:
            known = int(self.init_busy) | bool(self.log & LOG_VALID) << 1
            if got & 0x3 != known or got & ~0xF3:
                return f"STATUS reads {got:#x}, the model has {known:#x} in bits 1:0 and nothing above bit 7"
            waiting = got >> STATUS_WB_SHIFT & 0xF
            for bank in range(4):
                if waiting >> bank & 1 and (bank >= self.config.banks or self.wb[bank] is None):
                    return f"STATUS shows a write-back waiting in bank {bank}, the model has none"
            return None
        if addr == WB_CANCELLED and self._drain_open():
            # the registers are emptied at edge d + 1, which the model places at a later edge
            low = self.counters[addr]
            high = low + self.either + sum(register is not None for register in self.wb)
            if not low <= got <= high:
                return f"{name} reads {got} in the init drain, the model has {low} to {high}"
            return None
        if addr in (WB_WRITTEN, WB_CANCELLED):
            low = self.counters[addr]
            if not low <= got <= low + self.either:
                return f"{name} reads {got}, the model has {low} and {self.either} written or cancelled"
            # the other counter takes the rest once read
            taken = got - low
            other = WB_CANCELLED if addr == WB_WRITTEN else WB_WRITTEN
            self.counters[addr] = got
            self.count(other, self.either - taken)
            self.either = 0
            return None
        if addr in (SWEEPS, SCRUB_POSITION):
            if got > COUNT_MAX:
                return f"{name} reads {got:#x}, wider than 16 bits"
            return None
        raise AssertionError(f"no rule for {name}")

    def reg_write(self, addr, data, strb=0xF, edge=None):
        """A register write performed at `edge`. Returns PSLVERR."""
        if not 0 <= data <= 0xFFFF_FFFF or not 0 <= strb <= 0xF:
            raise ValueError(f"write {data:#x} with strobe {strb:#x}")
        addr &= 0xFFC
        if addr not in REGISTERS:
            return True
        access = REGISTERS[addr][1]
        lanes = strobe_mask(strb)
        if access == RO:
            return False
        if access == WC:
            if strb:
                if addr in (WB_WRITTEN, WB_CANCELLED) and self.either:
                    raise Undetermined(f"clear of {REGISTER_NAMES[addr]} while {self.either} write-backs "
                                       "are open between written and cancelled; read it first")
                self.counters[addr] = 0
            return False
        if addr == ERROR_LOG:
            if data & lanes & LOG_VALID:
                self.log = 0
            return False
        if addr == IRQ_STATUS:
            self.irq_status &= ~(data & lanes) & IRQ_MASK
            return False
        mask = REGISTERS[addr][3]
        self.regs[addr] = (self.regs[addr] & ~lanes | data & lanes) & mask
        if addr == CTRL and data & lanes & CTRL_INIT_START:
            self._init_start(edge)
        return False

    def reg(self, name):
        return self.reg_read(REGISTER_BY_NAME[name])[0]
