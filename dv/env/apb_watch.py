import cocotb

APB_OUTPUTS = ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot")


class ApbTransfer:
    __slots__ = ("setup", "done", "write", "addr", "data", "error")

    def __init__(self, setup, write, addr, data):
        self.setup = setup  # cycle of the setup phase
        self.done = None    # cycle whose rising edge completes the transfer
        self.write = write
        self.addr = addr
        self.data = data    # write data, or read data once done
        self.error = None

    @property
    def access(self):
        return self.setup + 1

    @property
    def waits(self):
        return self.done - self.access

    def __repr__(self):
        kind = "write" if self.write else "read"
        state = f"done {self.done}, {self.waits} wait states" if self.done is not None else "open"
        return f"ApbTransfer({kind} {self.addr:#05x} = {self.data:#010x}, setup {self.setup}, {state})"


class ApbWatch:
    """Records every APB transfer with its cycles in the numbering of the codec models.

    It samples at the same falling edges as the codecs, through their event list, so a
    transfer's cycles compare directly with the cycles of the characters.
    """

    def __init__(self, env, idle_ready=False):
        self.env = env
        self.dut = env.dut
        self.transfers = []
        self.current = None
        self.idle_ready = idle_ready  # fail on PREADY high outside an access phase
        self.idle_cycles = 0
        self.env.bank.at(self.env.cycle + 1, self._tick)

    def _value(self, name):
        text = str(getattr(self.dut, f"apb_{name}").value)
        try:
            return int(text, 2)
        except ValueError:
            raise AssertionError(f"cycle {self.env.cycle}: apb_{name} is unknown ({text})") from None

    def _tick(self):
        cycle = self.env.cycle
        self.env.bank.at(cycle + 1, self._tick)
        if self.idle_ready and not self.env.bank.in_reset and not (self._value("psel") and self._value("penable")):
            if self._value("pready"):
                phase = "a setup phase" if self._value("psel") else "an idle cycle"
                raise AssertionError(f"cycle {cycle}: apb_pready is high in {phase}")
            self.idle_cycles += 1
        if not self._value("psel"):
            if self.current is not None and self.current.done is None:
                # the transfer was abandoned by a reset of the bus
                self.current = None
            return
        if not self._value("penable"):
            write = bool(self._value("pwrite"))
            self.current = ApbTransfer(cycle, write, self._value("paddr"), self._value("pwdata") if write else 0)
            self.transfers.append(self.current)
            return
        if self.current is None or self.current.done is not None:
            raise AssertionError(f"cycle {cycle}: APB access phase without a setup phase")
        if self._value("pready"):
            self.current.done = cycle
            self.current.error = bool(self._value("pslverr"))
            if not self.current.write:
                self.current.data = self._value("prdata")

    def last(self):
        return self.transfers[-1]

    def since(self, count):
        return self.transfers[count:]


def reset_apb_host(env):
    """Return the APB host to idle, as a reset of the bus master would.

    cocotbext-apb has no reset, so its task is cancelled and started again, and an access
    it was waiting on is dropped.
    """
    host = env.apb
    host.clear()
    task = host._run_coroutine_obj
    if task is not None and not task.done():
        task.cancel()
    for name in APB_OUTPUTS:
        getattr(host.bus, name).value = 0
    host._run_coroutine_obj = cocotb.start_soon(host._run())
    host._idle.set()
