import re
from collections import deque
from dataclasses import dataclass, field
from typing import Optional

PORTS = 17
WORDS = 224
LOOKUP_WORDS = 223  # header 255 is never looked up
DATA_BITS = 19
WORD_BITS = 25
FIRST_LOGICAL = 32
WAIT_LIMIT = 16
PIPELINE = 2  # RAM access in cycle t, registered result seen in cycle t + 2
CONFIG_LIMIT = WAIT_LIMIT + PIPELINE
CLEAR_START_LIMIT = 2  # cycles after reset before the first clear write
READY_LIMIT = 2  # cycles after the last clear write before ready_o

# The write-back may leave one correction stage later than a lookup result, wait out the
# 16-cycle bound and then yield one more cycle to a configuration access that aged with it.
WRITEBACK_LIMIT = PIPELINE + 1 + WAIT_LIMIT + 1
SCRUB_LATE = WAIT_LIMIT + 2


def popcount(value):
    return bin(value).count("1")


def entry_text(entry):
    if entry is None:
        return "unusable"
    return f"mask {entry >> 2:#07x} delete {entry >> 1 & 1} high {entry & 1}"


class Violation(AssertionError):
    pass


# OBSERVATIONS
@dataclass
class ConfigRequest:
    write: bool
    index: int
    entry: int
    flip: int = 0  # bits of the encoded word upset before it reaches the table


@dataclass
class Cycle:
    reset: bool
    lookup_valid: int
    headers: tuple
    config: Optional[ConfigRequest]
    scrub_period: int
    flips: tuple  # (index, bits) applied at the start of the cycle
    grant: int = 0
    response: Optional[tuple] = None  # (port, entry, uncorrectable)
    config_response: Optional[tuple] = None  # (entry, uncorrectable)
    ready: bool = False
    corrected: bool = False
    uncorrectable: bool = False
    ecc_index: int = 0
    tmr_err: int = 0
    ram: Optional[tuple] = None  # (write, address, data)


# STATE
@dataclass
class Word:
    entry: int
    raw: int  # what the RAM holds in bits 24:0
    noise: int = 0  # bits flipped since the last write


@dataclass
class Result:
    entry: Optional[int]
    uncorrectable: Optional[bool]  # None when more than two bits were flipped
    event: Optional[str]
    noise: int


@dataclass
class ConfigState:
    request: ConfigRequest
    start: int
    access: Optional[int] = None
    result: Optional[Result] = None
    response: Optional[int] = None


@dataclass
class Lookup:
    grant: int
    port: int
    index: int
    result: Result


@dataclass
class Writeback:
    index: int
    read: int
    raw: int
    optional: bool = False  # the scrubber was stopped after the read


@dataclass
class Waiting:
    since: int
    others: dict = field(default_factory=dict)  # grants to other ports while this one waits


class TableModel:
    def __init__(self):
        self.cycle = -1
        self.code_of = {}
        self.stats = {}
        self.words = [None] * WORDS
        self.scrub_reads = []
        self.events_seen = []
        self.writebacks_done = []
        self.ram_trace = deque(maxlen=WAIT_LIMIT)
        self.late = []  # arbitration timing and scrub order faults, reported at the end of the test
        self.last_access = None
        self.in_reset = True
        self.period = 0
        self._reset_state()

    def count(self, name, amount=1):
        self.stats[name] = self.stats.get(name, 0) + amount

    def note_late(self, text):
        self.late.append(f"cycle {self.cycle}: {text}")

    def fail(self, text):
        raise Violation(f"cycle {self.cycle}: {text}")

    def _reset_state(self):
        self.lookups = []
        self.waiting = {}
        self.events = deque()
        self.config = None
        self.writebacks = []
        self.release = None
        self.clear_written = set()
        self.clear_last = None
        self.clear_data = None
        self.ready_cycle = None
        self.scrub_due = None  # first cycle of the next scrub read, None while stopped
        self.scrub_index = None
        self.scrub_flagged = None
        self.ram_trace.clear()

    @property
    def clear_done(self):
        return len(self.clear_written) == WORDS

    @property
    def ready(self):
        return self.ready_cycle is not None

    # READ OUTCOME
    def read(self, index):
        word = self.words[index]
        if word is None:
            self.fail(f"word {index} read before the clear wrote it")
        flipped = popcount(word.noise)
        if flipped == 0:
            return Result(word.entry, False, None, 0)
        if flipped == 1:
            return Result(word.entry, False, "corrected", word.noise)
        if flipped == 2:
            return Result(None, True, "uncorrectable", word.noise)
        return Result(None, None, None, word.noise)

    def write(self, index, entry, raw, source):
        known = self.code_of.get(entry)
        if known is None:
            self.check_code(entry, raw)
            self.code_of[entry] = raw
        elif known != raw:
            self.fail(f"{source} wrote {raw:#09x} to word {index} for {entry_text(entry)}, "
                      f"which was written as {known:#09x} before")
        self.words[index] = Word(entry, raw)

    def check_code(self, entry, raw):
        # SECDED needs four or more bits between any two code words.
        for other, word in list(self.code_of.items())[:512]:
            distance = popcount(word ^ raw)
            if distance < 4:
                self.fail(f"code words of {entry_text(entry)} ({raw:#09x}) and {entry_text(other)} "
                          f"({word:#09x}) are {distance} bits apart")

    # ONE CYCLE
    def observe(self, seen: Cycle):
        self.cycle += 1
        if seen.reset:
            self._observe_reset(seen)
            return
        if self.in_reset:
            self.in_reset = False
            self._reset_state()
            self.release = self.cycle
            self.words = [None] * WORDS

        # A period of 0 stops the scrubber at once and a restart reads at once. A change
        # between two running periods waits for the next read.
        if seen.scrub_period != self.period:
            if seen.scrub_period == 0:
                self.scrub_due = None
                for writeback in self.writebacks:
                    writeback.optional = True
            elif self.period == 0 and self.ready:
                self.scrub_due = self.cycle
            self.period = seen.scrub_period

        for index, bits in seen.flips:
            word = self.words[index]
            if word is None:
                self.fail(f"flip of word {index} before it was written")
            word.noise ^= bits
            word.raw ^= bits

        if seen.tmr_err:
            self.fail(f"tmr_err_o is {seen.tmr_err:#x} with no replica upset")

        self._check_lookup_response(seen)
        self._check_events(seen)
        self._track_config(seen)
        self._check_ready(seen)
        kind = self._classify(seen)
        self._check_config_response(seen)
        self._check_arbitration(seen, kind)
        self.ram_trace.append(seen.ram is not None)
        self.last_access = seen.ram[1] if seen.ram is not None else None

    def _observe_reset(self, seen):
        quiet = {
            "lookup_gnt_o": seen.grant,
            "lookup response": seen.response is not None,
            "configuration response": seen.config_response is not None,
            "ready_o": seen.ready,
            "ecc_corrected_o": seen.corrected,
            "ecc_uncorrectable_o": seen.uncorrectable,
        }
        loud = [name for name, value in quiet.items() if value]
        if loud:
            self.fail(f"in reset: {', '.join(loud)} not low")
        self.in_reset = True
        self._reset_state()
        self.count("reset_cycles")

    # RESPONSES
    def _check_lookup_response(self, seen):
        due = [lookup for lookup in self.lookups if lookup.grant + PIPELINE == self.cycle]
        self.lookups = [lookup for lookup in self.lookups if lookup.grant + PIPELINE > self.cycle]
        if due:
            lookup = due[0]
            if seen.response is None:
                self.fail(f"no lookup response for port {lookup.port} granted in cycle {lookup.grant}")
            port, entry, uncorrectable = seen.response
            if port != lookup.port:
                self.fail(f"lookup response names port {port}, expected {lookup.port}")
            self._check_result("lookup", lookup.index, lookup.result, entry, uncorrectable)
            self.count("lookups")
        elif seen.response is not None:
            self.fail(f"lookup response {seen.response} with no lookup granted two cycles before")

    def _check_config_response(self, seen):
        config = self.config
        if seen.config_response is not None:
            if config is None or config.response is not None:
                self.fail("configuration response with no request waiting for one")
            if config.access is None:
                self.fail("configuration response before the RAM access")
            earliest = config.access + (0 if config.request.write else 1)
            if not earliest <= self.cycle <= config.access + PIPELINE:
                self.fail(f"configuration response in cycle {self.cycle} for a RAM access in cycle "
                          f"{config.access}")
            entry, uncorrectable = seen.config_response
            if config.request.write:
                if uncorrectable:
                    self.fail("configuration write answered as uncorrectable")
            else:
                self._check_result("configuration read", config.request.index, config.result, entry,
                                   uncorrectable)
            config.response = self.cycle
            self.count("config_writes" if config.request.write else "config_reads")
        elif config is not None and config.response is None:
            if config.access is not None and self.cycle > config.access + PIPELINE:
                self.fail(f"no configuration response for the RAM access in cycle {config.access}")
            start = max(config.start, self.ready_cycle if self.ready else self.cycle)
            if self.ready and self.cycle - start >= CONFIG_LIMIT:
                self.fail(f"configuration request of cycle {config.start} not answered within "
                          f"{CONFIG_LIMIT} cycles")

    def _check_result(self, what, index, result, entry, uncorrectable):
        if result.uncorrectable is None:
            return
        if result.uncorrectable:
            if not uncorrectable:
                self.fail(f"{what} of word {index} with bits {result.noise:#09x} flipped returned "
                          f"{entry_text(entry)} without the uncorrectable flag")
            return
        if uncorrectable:
            self.fail(f"{what} of word {index} flagged uncorrectable, bits flipped {result.noise:#x}")
        if entry != result.entry:
            self.fail(f"{what} of word {index} returned {entry_text(entry)}, expected "
                      f"{entry_text(result.entry)} (bits flipped {result.noise:#x})")

    # ECC EVENTS
    def _check_events(self, seen):
        while self.events and self.events[0][0] + PIPELINE < self.cycle:
            read, kind, index, source = self.events.popleft()
            self.fail(f"no {kind} pulse for the {source} read of word {index} in cycle {read}")
        if seen.corrected and seen.uncorrectable:
            self.fail("ecc_corrected_o and ecc_uncorrectable_o in the same cycle")
        if not (seen.corrected or seen.uncorrectable):
            return
        kind = "corrected" if seen.corrected else "uncorrectable"
        if not self.events or self.events[0][0] + 1 > self.cycle:
            self.fail(f"{kind} pulse for word {seen.ecc_index} with no erroneous lookup or scrub read")
        read, expected, index, source = self.events.popleft()
        if kind != expected or seen.ecc_index != index:
            self.fail(f"{kind} pulse for word {seen.ecc_index}, expected {expected} for word {index} "
                      f"({source} read in cycle {read})")
        self.events_seen.append((self.cycle, kind, index, source))
        self.count(f"{source}_{kind}")

    def _expect_event(self, result, index, source):
        if result.event is not None:
            self.events.append((self.cycle, result.event, index, source))

    # CONFIGURATION REQUEST
    def _track_config(self, seen):
        config = self.config
        if config is not None and config.response is not None and config.response < self.cycle:
            if seen.config is not None:
                self.fail("bench kept the configuration request after its response")
            self.config = None
            config = None
        if seen.config is None:
            if config is not None:
                self.fail("bench dropped a configuration request before its response")
            return
        if config is None:
            self.config = ConfigState(seen.config, self.cycle)
        elif config.request != seen.config:
            self.fail("bench changed a configuration request while it waited")

    # READY
    def _check_ready(self, seen):
        if seen.ready:
            if not self.clear_done and len(self.clear_written) < WORDS - 1:
                self.fail(f"ready_o after {len(self.clear_written)} clear writes")
            if self.ready_cycle is None:
                self.ready_cycle = self.cycle
                if self.period:
                    self.scrub_due = self.cycle
        elif self.ready:
            self.fail("ready_o fell without a reset")
        elif self.clear_done and self.cycle > self.clear_last + READY_LIMIT:
            self.fail(f"ready_o still low {self.cycle - self.clear_last} cycles after the clear")

    # RAM ACCESS
    def _classify(self, seen):
        ram = seen.ram
        if seen.grant & (seen.grant - 1):
            self.fail(f"several lookup grants {seen.grant:#x}")
        if seen.grant & ~seen.lookup_valid:
            self.fail(f"lookup grant {seen.grant:#x} to a port without a request ({seen.lookup_valid:#x})")
        if seen.grant and not seen.ready:
            self.fail(f"lookup grant {seen.grant:#x} while ready_o is low")
        if ram is not None and ram[1] >= WORDS:
            self.fail(f"RAM access to word {ram[1]}")

        if not self.clear_done:
            if seen.grant:
                self.fail(f"lookup grant {seen.grant:#x} during the clear")
            return self._clear(ram)

        if seen.grant:
            return self._lookup(seen, ram)

        if ram is None:
            return None

        write, index, data = ram
        config = self.config
        if config is not None and config.access is None:
            request = config.request
            matches = write == request.write and index == request.index
            aged = self.cycle - config.start >= WAIT_LIMIT
            # Each waiting access ages on its own, so only an aged configuration access steps
            # over the lookups; a matching access that is not aged is an aged scrub access.
            if matches and (aged or not seen.lookup_valid):
                return self._config_access(write, index, data)
            if aged or not seen.lookup_valid:
                self.fail(f"{'write' if write else 'read'} of word {index} went ahead of the waiting "
                          f"configuration {'write' if request.write else 'read'} of word {request.index}")
            # Otherwise an aged scrub access steps over the lookups, which still hold off the
            # younger configuration access.

        if write:
            match = [wb for wb in self.writebacks if wb.index == index]
            if not match:
                self.fail(f"RAM write of {data:#09x} to word {index} with no configuration write or "
                          f"scrub write-back due")
            # A write-back that a test made optional may still be listed for the same word, and
            # the write that repairs the word settles it too.
            writeback = next((wb for wb in match if not wb.optional), match[0])
            if data != writeback.raw:
                self.fail(f"scrub write-back of word {index} wrote {data:#09x}, expected the "
                          f"corrected word {writeback.raw:#09x}")
            self.writebacks = [wb for wb in self.writebacks
                               if wb is not writeback and not (wb.optional and wb.index == index)]
            self.write(index, self.words[index].entry, data, "scrub write-back")
            self.writebacks_done.append((writeback, self.cycle))
            self.count("writebacks")
            return "writeback"

        return self._scrub(seen, index)

    def _config_access(self, write, index, data):
        config = self.config
        config.access = self.cycle
        if write:
            # The table stores the word as given, upset bits included.
            flip = config.request.flip
            self.write(index, config.request.entry, data ^ flip, "configuration write")
            self.words[index].raw = data
            self.words[index].noise = flip
            cancelled = [wb for wb in self.writebacks if wb.index == index]
            if cancelled:
                self.count("writebacks_cancelled", len(cancelled))
            self.writebacks = [wb for wb in self.writebacks if wb.index != index]
            self._race_note(index)
        else:
            config.result = self.read(index)
            if config.result.event:
                self.count(f"config_read_{config.result.event}")
        return "config"

    def _clear(self, ram):
        if self.release is None:
            self.fail("clear outside a reset")
        if ram is None:
            if self.clear_written or self.cycle - self.release >= CLEAR_START_LIMIT:
                self.fail(f"no clear write in cycle {self.cycle - self.release} after reset "
                          f"({len(self.clear_written)} words written)")
            return None
        write, index, data = ram
        if not write:
            self.fail(f"RAM read of word {index} during the clear")
        if index in self.clear_written:
            self.fail(f"clear wrote word {index} twice")
        if self.clear_data is not None and data != self.clear_data:
            self.fail(f"clear wrote {data:#09x} to word {index} after {self.clear_data:#09x}")
        self.clear_data = data
        self.clear_written.add(index)
        self.write(index, 0, data, "clear")
        if self.clear_done:
            self.clear_last = self.cycle
        return "clear"

    def _lookup(self, seen, ram):
        port = seen.grant.bit_length() - 1
        header = seen.headers[port]
        index = header - FIRST_LOGICAL
        if ram is None or ram[0] or ram[1] != index:
            self.fail(f"lookup grant to port {port} (header {header}) but the RAM saw {ram}")
        result = self.read(index)
        self.waiting.pop(port, None)
        self.lookups.append(Lookup(self.cycle, port, index, result))
        self._expect_event(result, index, "lookup")
        for other, wait in self.waiting.items():
            wait.others[port] = wait.others.get(port, 0) + 1
            if wait.others[port] > 1:
                self.fail(f"port {port} granted twice while port {other} waited since cycle {wait.since}")
        self._race_note(index)
        return "lookup"

    def _race_note(self, index):
        # Count a lookup and a configuration write of one word that reach the RAM within
        # the pipeline of each other, so a test can see that its races happened.
        config = self.config
        if config is None or not config.request.write or config.request.index != index:
            return
        for lookup in self.lookups:
            if lookup.index == index and config.access is not None:
                gap = config.access - lookup.grant
                if abs(gap) <= PIPELINE:
                    self.count("race_new" if gap < 0 else "race_old")

    def _scrub(self, seen, index):
        if self.period == 0:
            self.fail(f"scrub read of word {index} with the scrub period 0")
        if self.scrub_due is None or self.cycle < self.scrub_due:
            self.note_late(f"scrub read of word {index} before it was due (due in cycle {self.scrub_due})")
        elif seen.lookup_valid and self.cycle - self.scrub_due < WAIT_LIMIT:
            self.note_late(f"scrub read of word {index} went ahead of lookups after waiting "
                           f"{self.cycle - self.scrub_due} cycles")
        if index >= LOOKUP_WORDS:
            self.note_late(f"scrub read of word {index}, which is never read")
        elif self.scrub_index is not None and index != (self.scrub_index + 1) % LOOKUP_WORDS:
            self.note_late(f"scrub read of word {index} after word {self.scrub_index}")
        self.scrub_index = index
        self.scrub_due = self.cycle + self.period
        for writeback in self.writebacks:
            if not writeback.optional and self.cycle >= writeback.read + PIPELINE + 1 and not seen.lookup_valid:
                self.fail(f"scrub read of word {index} ahead of the write-back of word {writeback.index} "
                          f"read in cycle {writeback.read}")
        result = self.read(index)
        self._expect_event(result, index, "scrub")
        if result.event == "corrected":
            word = self.words[index]
            self.writebacks.append(Writeback(index, self.cycle, word.raw ^ word.noise))
        self.scrub_reads.append((self.cycle, index))
        self.count("scrub_reads")
        return "scrub"

    # ARBITRATION
    def _check_arbitration(self, seen, kind):
        for port in range(PORTS):
            if seen.lookup_valid >> port & 1:
                if port not in self.waiting and not seen.grant >> port & 1:
                    self.waiting[port] = Waiting(self.cycle)
            else:
                self.waiting.pop(port, None)

        if not (self.clear_done and self.ready):
            return

        if seen.lookup_valid and not seen.grant:
            if kind is None:
                self.fail(f"lookups {seen.lookup_valid:#x} waiting while the RAM is idle")
            # Any access that waited 16 cycles saw the RAM busy in each of them, and waiting
            # through the clear counts. A configuration access that steps over lookups sooner is
            # noted with the scrubber's faults, so the rest of the test still runs.
            busy = sum(self.ram_trace)
            waited = self.cycle - self.config.start if kind == "config" else 0
            if busy < WAIT_LIMIT and waited < WAIT_LIMIT:
                self.fail(f"{kind} went ahead of lookups {seen.lookup_valid:#x} with the RAM busy in "
                          f"only {busy} of the previous {WAIT_LIMIT} cycles")
            if kind == "config" and waited < WAIT_LIMIT:
                self.note_late(f"configuration access went ahead of lookups after waiting {waited} cycles")
            self.count(f"{kind}_ahead_of_lookups")

        config = self.config
        if config is not None and config.access is None:
            if kind is None:
                self.fail("configuration request waiting while the RAM is idle")
            waited = self.cycle - max(config.start, self.ready_cycle)
            if waited >= WAIT_LIMIT:
                self.fail(f"configuration request waited more than {WAIT_LIMIT} cycles for the RAM")

        for writeback in self.writebacks:
            if writeback.optional:
                continue
            if kind is None and self.cycle >= writeback.read + PIPELINE + 2:
                self.fail(f"write-back of word {writeback.index} waiting while the RAM is idle")
            if self.cycle - writeback.read == WRITEBACK_LIMIT:
                self.note_late(f"write-back of word {writeback.index} read in cycle {writeback.read} "
                               f"still waiting")

        due = self.scrub_due
        if due is not None and kind != "scrub" and self.cycle >= due and self.scrub_flagged != due:
            if kind is None and not any(not writeback.optional for writeback in self.writebacks):
                self.scrub_flagged = due
                self.note_late(f"RAM idle with the scrub read due since cycle {due}")
            elif self.cycle >= due + SCRUB_LATE:
                self.scrub_flagged = due
                self.note_late(f"scrub read due in cycle {due} still waiting")

    # END OF TEST
    def settle_check(self):
        if self.events:
            self.fail(f"ECC pulses still expected: {list(self.events)}")
        if self.lookups:
            self.fail(f"lookup responses still expected: {self.lookups}")
        if any(not writeback.optional for writeback in self.writebacks):
            self.fail(f"scrub write-backs never done: {self.writebacks}")
        if self.late:
            kinds = {}
            for text in self.late:
                kind = re.sub(r"\d+", "N", text.split(": ", 1)[1])
                kinds[kind] = kinds.get(kind, 0) + 1
            summary = "; ".join(f"{count} x {kind}" for kind, count in sorted(kinds.items()))
            self.fail(f"{len(self.late)} arbitration timing or scrub order faults, first {self.late[0]} ({summary})")
