import random
from collections import deque

from cocotb import start_soon
from cocotb.triggers import Event, FallingEdge

NUM_LINKS = 16
LINKS = range(1, NUM_LINKS + 1)
CHAR_W = 9
CHAR_MASK = 0x1FF
CODE_W = 8
CODE_MASK = 0xFF
FLAG = 0x100
LINK_MASK = (1 << NUM_LINKS) - 1

# LINK STATES
UP, ERR, DOWN = "up", "err", "down"


def is_end(char):
    return char >= FLAG


class RxItem:
    """One packet queued at a codec, header first, end marker last."""

    __slots__ = ("chars", "delay", "cut_after", "cut_err", "cut_down", "flags", "expect", "start_cycle", "end_cycle")

    def __init__(self, chars, delay=0, cut_after=None, cut_err=True, cut_down=40, flags=None, expect=True):
        self.chars = list(chars)
        self.delay = delay          # idle cycles before the header
        self.cut_after = cut_after  # lose the link once this many characters went in
        self.cut_err = cut_err      # lose it by an error pulse rather than a plain fall
        self.cut_down = cut_down    # cycles the link stays down
        self.flags = flags          # scoreboard flags of what it turns into, instead of the policy
        self.expect = expect        # False when the test states the expectation itself
        self.start_cycle = None     # cycle in which the header transferred
        self.end_cycle = None


class CodecPort:
    def __init__(self, port, rng):
        self.port = port
        self.rng = rng
        self.shift = CHAR_W * (port - 1)
        self.bit = 1 << (port - 1)

        # RECEIVE SIDE
        self.queue = deque()
        self.item = None
        self.index = 0
        self.accepted = []
        self.wait = 0
        self.offered = None     # character held on rx_char while not taken
        self.gap = 0.0          # chance of an idle cycle before a character
        self.offer_in_reset = False

        # TRANSMIT SIDE
        self.ready_prob = 1.0
        self.ready_hold = False
        self.received = []
        self.first_valid = None
        self.tx_count = 0
        self.rx_count = 0
        self.trace = None        # (cycle, character) of every transfer, when a list
        self.hold_after = None   # hold ready low once tx_count reaches this
        self.drop_after = None   # (count, err, down): lose the link once tx_count reaches count

        # LINK
        self.state = UP

    @property
    def rx_busy(self):
        return bool(self.queue) or self.item is not None

    def drop_packet(self):
        self.item = None
        self.index = 0
        self.accepted = []
        self.offered = None


class LinkBank:
    """The sixteen codecs, served by one coroutine at every falling clock edge.

    Outputs are sampled and inputs driven half a cycle before the rising edge that
    samples them, so a transfer is known in the cycle it is set up. Cycle numbers count
    falling edges from the start of the test.
    """

    def __init__(self, dut, env, rng=None):
        self.dut = dut
        self.env = env
        self.rng = rng or random.Random(0)
        self.ports = {port: CodecPort(port, random.Random(self.rng.getrandbits(32))) for port in LINKS}
        self.cycle = 0
        self.watchdog = None
        self.events = {}
        self.tc_schedule = {}
        self.reset_left = 0
        self.clear_queues = True
        self.in_reset = False
        self.reset_done = Event()
        self.last_activity = 0
        self.on_release = []  # called as reset is released
        self._written = {}

    # SCHEDULING

    def at(self, cycle, action):
        if cycle <= self.cycle:
            raise ValueError(f"cycle {cycle} is not in the future (now {self.cycle})")
        self.events.setdefault(cycle, []).append(action)

    def send(self, port, item):
        self.ports[port].queue.append(item)

    def drop_link(self, port, err=True, down=40, cycle=None):
        """Lose the link of `port` in `cycle` (next cycle by default) and restart it `down` cycles later."""
        start = self.cycle + 1 if cycle is None else cycle
        codec = self.ports[port]

        def lose():
            self._lose_link(codec, err)

        def restart():
            codec.state = UP
            self.env.link_changed(port, True)

        self.at(start, lose)
        self.at(start + (1 if err else 0) + down, restart)

    def timecode(self, cycle, codes):
        self.tc_schedule.setdefault(cycle, {}).update(codes)

    def _lose_link(self, codec, err):
        if codec.state != UP:
            return
        codec.state = ERR if err else DOWN
        self.env.link_changed(codec.port, False)
        if codec.accepted:
            self.env.rx_packet(codec.port, codec.accepted, cut=True, item=codec.item)
        if codec.item is not None:
            codec.drop_packet()
        if codec.received:
            self.env.tx_packet(codec.port, codec.received, cut=True, first_valid=codec.first_valid)
        codec.received = []
        codec.first_valid = None

    # SIGNAL ACCESS

    def _write(self, name, value):
        if self._written.get(name) != value:
            getattr(self.dut, name).value = value
            self._written[name] = value

    def _read(self, name):
        text = str(getattr(self.dut, name).value)
        try:
            return int(text, 2)
        except ValueError:
            raise AssertionError(f"cycle {self.cycle}: {name} is unknown ({text})") from None

    def start(self):
        self._write("rst_n", 0)
        self.in_reset = True
        for name in ("rx_valid", "rx_char", "link_err", "tc_valid_in", "tc_code_in", "tx_ready"):
            self._write(name, 0)
        self._write("link_up", LINK_MASK)
        start_soon(self.run())

    # CLOCKED LOOP

    async def run(self):
        falling = FallingEdge(self.dut.clk)
        ports = list(self.ports.values())
        env = self.env
        while True:
            await falling
            self.cycle += 1
            cycle = self.cycle
            if self.watchdog is not None and cycle > self.watchdog:
                raise AssertionError(f"watchdog: test still running after {self.watchdog} cycles")

            actions = self.events.pop(cycle, None)
            if actions:
                for action in actions:
                    action()

            # RESET
            if self.reset_left:
                self._reset_cycle(ports)
                continue

            rx_ready = self._read("rx_ready")
            tx_valid = self._read("tx_valid")
            tx_text = str(self.dut.tx_char.value) if tx_valid else None

            # RECEIVE
            rx_valid = 0
            rx_char = self._written.get("rx_char", 0)
            link_up = 0
            link_err = 0
            for codec in ports:
                if codec.state is not UP:
                    # the error pulse comes with the link still up, and the fall follows it
                    if codec.state is ERR:
                        link_up |= codec.bit
                        link_err |= codec.bit
                        codec.state = DOWN
                    continue
                link_up |= codec.bit

                char = codec.offered
                if char is None:
                    if codec.item is None:
                        if not codec.queue:
                            continue
                        codec.item = codec.queue.popleft()
                        codec.index = 0
                        codec.accepted = []
                        codec.wait = codec.item.delay
                    if codec.wait:
                        codec.wait -= 1
                        continue
                    if codec.index >= len(codec.item.chars):
                        continue
                    if codec.gap and codec.rng.random() < codec.gap:
                        continue
                    char = codec.item.chars[codec.index]
                    codec.offered = char
                    rx_char = (rx_char & ~(CHAR_MASK << codec.shift)) | (char << codec.shift)
                rx_valid |= codec.bit
                if not rx_ready & codec.bit:
                    continue
                self.last_activity = cycle

                # taken at the coming rising edge
                item = codec.item
                if not codec.accepted:
                    item.start_cycle = cycle
                codec.accepted.append(char)
                codec.offered = None
                codec.index += 1
                codec.rx_count += 1
                if is_end(char):
                    item.end_cycle = cycle
                    accepted = codec.accepted
                    codec.drop_packet()
                    env.rx_packet(codec.port, accepted, cut=False, item=item)
                elif item.cut_after is not None and codec.index >= item.cut_after:
                    self.drop_link(codec.port, err=item.cut_err, down=item.cut_down)

            # TRANSMIT
            tx_ready = 0
            for codec in ports:
                if codec.state is not UP or codec.ready_hold:
                    continue
                if codec.ready_prob >= 1.0 or codec.rng.random() < codec.ready_prob:
                    tx_ready |= codec.bit
            if tx_valid:
                for codec in ports:
                    if not tx_valid & codec.bit or codec.state is not UP:
                        continue
                    if codec.first_valid is None:
                        codec.first_valid = cycle
                    if not tx_ready & codec.bit:
                        continue
                    high = len(tx_text) - codec.shift
                    field = tx_text[high - CHAR_W:high]
                    try:
                        char = int(field, 2)
                    except ValueError:
                        raise AssertionError(f"cycle {cycle}: tx_char of port {codec.port} is unknown ({field})") from None
                    codec.tx_count += 1
                    self.last_activity = cycle
                    codec.received.append(char)
                    if codec.trace is not None:
                        codec.trace.append((cycle, char))
                    if codec.hold_after is not None and codec.tx_count >= codec.hold_after:
                        codec.ready_hold = True
                        codec.hold_after = None
                    if codec.drop_after is not None and codec.tx_count >= codec.drop_after[0]:
                        self.drop_link(codec.port, err=codec.drop_after[1], down=codec.drop_after[2])
                        codec.drop_after = None
                    if is_end(char):
                        received, first = codec.received, codec.first_valid
                        codec.received = []
                        codec.first_valid = None
                        env.tx_packet(codec.port, received, cut=False, first_valid=first, end=cycle)

            # TIME-CODES
            env.timecodes_compared()
            codes = self.tc_schedule.pop(cycle, None)
            tc_valid = 0
            tc_code = self._written.get("tc_code_in", 0)
            if codes:
                for port, code in codes.items():
                    tc_valid |= 1 << (port - 1)
                    shift = CODE_W * (port - 1)
                    tc_code = (tc_code & ~(CODE_MASK << shift)) | (code << shift)
                env.timecodes_in(cycle, codes)
            tc_out = self._read("tc_valid_out")
            if tc_out:
                text = str(self.dut.tc_code_out.value)
                out = {}
                for port in LINKS:
                    if tc_out >> (port - 1) & 1:
                        high = len(text) - CODE_W * (port - 1)
                        out[port] = int(text[high - CODE_W:high], 2)
                env.timecodes_out(cycle, out)

            self._write("rx_char", rx_char)
            self._write("rx_valid", rx_valid)
            self._write("tx_ready", tx_ready)
            self._write("link_up", link_up)
            self._write("link_err", link_err)
            self._write("tc_code_in", tc_code)
            self._write("tc_valid_in", tc_valid)

    def _reset_cycle(self, ports):
        entering = not self.in_reset
        if entering:
            self._write("rst_n", 0)
            self.in_reset = True
            self.reset_done.clear()
            self.env.reset_entered()

            # codecs are reset with the router
            for codec in ports:
                if codec.accepted or not codec.offer_in_reset:
                    codec.drop_packet()
                if self.clear_queues:
                    codec.queue.clear()
                codec.received = []
                codec.first_valid = None
        else:
            self.env.check_reset_outputs()

        rx_valid = 0
        rx_char = self._written.get("rx_char", 0)
        for codec in ports:
            if codec.offer_in_reset and codec.state is UP and codec.rx_busy:
                if codec.item is None:
                    codec.item = codec.queue.popleft()
                    codec.index = 0
                    codec.accepted = []
                    codec.wait = 0
                char = codec.item.chars[codec.index]
                codec.offered = char
                rx_char = (rx_char & ~(CHAR_MASK << codec.shift)) | (char << codec.shift)
                rx_valid |= codec.bit
        self._write("rx_char", rx_char)
        self._write("rx_valid", rx_valid)
        self._write("tx_ready", 0)
        self._write("tc_valid_in", 0)
        self._write("link_err", 0)

        # The cycle that asserts reset does not count, so even a one-cycle reset holds rst_n
        # low for a whole clock period.
        if entering:
            return
        self.reset_left -= 1
        if not self.reset_left:
            self._write("rst_n", 1)
            self.in_reset = False
            self.reset_done.set()
            for action in self.on_release:
                action()
            self.on_release = []
