from edac_code import CODE_BITS, CODE_MASK
from edac_model import COUNT_MAX, COUNTERS, DISAGREE, REGISTER_NAMES

COUNT_BITS = 16

VPI_HINT = ("the simulator build must give VPI access to the RAM arrays "
            "(for Verilator, public_flat_rw on memory of wwk_sram_sp)")


def as_int(handle):
    text = str(handle.value)
    try:
        return int(text, 2)
    except ValueError:
        return None


class Memory:
    """The stored words of every bank, {check bits as stored, data}, through the RAM arrays.

    Word address a lies in bank a % Banks at index a / Banks. Every change goes through the
    model as a flip relative to the word the model holds, so call flip() and force() between a
    falling and the next rising edge, with no request to that word taken and not yet decoded.
    """

    def __init__(self, env):
        self.env = env
        self.config = env.config
        self.arrays = []
        for bank in range(self.config.banks):
            try:
                array = env.dut.u_edac.gen_bank[bank].u_ram.memory
            except (AttributeError, IndexError):
                raise AssertionError(f"no RAM array for bank {bank} at u_edac.gen_bank[{bank}].u_ram.memory: "
                                     f"{VPI_HINT}") from None
            if len(array) != self.config.bank_words:
                raise AssertionError(f"{array._path} has {len(array)} words, the build has {self.config.bank_words}")
            self.arrays.append(array)
        self.codewords = {}  # addr: (word version, stored bits without the model's flips)

    def _cell(self, addr):
        if not 0 <= addr < self.config.words:
            raise ValueError(f"address {addr:#x} past the memory")
        return self.arrays[self.config.bank(addr)][self.config.index(addr)]

    def read(self, addr):
        """The 39 stored bits of `addr`, or None while any is unknown."""
        return as_int(self._cell(addr))

    def write_raw(self, addr, value):
        """Set the stored bits without telling the model (for the time before an init sweep)."""
        self._cell(addr).value = value & CODE_MASK

    def flip(self, addr, mask):
        """Invert the stored bits of `mask` in `addr`, in the design and in the model."""
        stored = self.read(addr)
        if stored is None:
            raise AssertionError(f"stored word {addr:#06x} is unknown")
        word = self.env.model.word(addr)
        self.codewords[addr] = (word.version, stored ^ word.flips)
        self._cell(addr).value = (stored ^ mask) & CODE_MASK
        self.env.model.flip(addr, mask)

    def codeword(self, addr):
        """The stored bits `addr` holds once repaired, where a backdoor flip recorded them, else None."""
        version, value = self.codewords.get(addr, (None, None))
        return value if version == self.env.model.word(addr).version else None

    def flip_bits(self, addr, *bits):
        mask = 0
        for bit in bits:
            if not 0 <= bit < CODE_BITS:
                raise ValueError(f"bit {bit} outside the stored word")
            mask ^= 1 << bit
        self.flip(addr, mask)

    def force(self, addr, value):
        """Store `value` in `addr`, told to the model as the flips that turn the stored word into it."""
        stored = self.read(addr)
        if stored is None:
            raise AssertionError(f"stored word {addr:#06x} is unknown")
        self.flip(addr, stored ^ value)


class CounterFlops:
    """The counters of the register unit (u_regs.u_counters.count_q), one 16-bit slot each in address order
    from SWEEPS. The build without TMR may leave out the DISAGREE slots at the top."""

    def __init__(self, env):
        self.env = env
        if not env.probes:
            raise AssertionError("the counter flops are internal probes, and this testbench runs without probes")
        try:
            self.handle = env.dut.u_edac.u_regs.u_counters.count_q
        except AttributeError:
            raise AssertionError("the counter flops u_edac.u_regs.u_counters.count_q are not reachable through VPI "
                                 "(for Verilator, public_flat_rw on count_q of wwk_reg_counters)") from None
        self.width = len(self.handle)
        allowed = [COUNT_BITS * len(COUNTERS)]
        if not env.config.tmr:
            allowed.append(COUNT_BITS * (len(COUNTERS) - len(DISAGREE)))
        if self.width not in allowed:
            raise AssertionError(f"count_q has {self.width} bits, expected one of {allowed} "
                                 f"({COUNT_BITS} for each counter)")
        slots = self.width // COUNT_BITS
        # DISAGREE slots of a build without TMR read 0 whatever they hold, so they are left alone
        self.slots = {addr: slot for slot, addr in enumerate(COUNTERS[:slots])
                      if env.config.tmr or addr not in DISAGREE}

    def read(self):
        value = as_int(self.handle)
        if value is None:
            raise AssertionError(f"{self.handle._path} holds unknown bits")
        return value

    def preload(self, values):
        """Set counters {addr: count} at the next falling edge, in the design and in the model."""
        unknown = [REGISTER_NAMES[addr] for addr in values if addr not in self.slots]
        if unknown:
            raise ValueError(f"no slot of count_q for {unknown}")

        def load():
            vector = self.read()
            for addr, count in values.items():
                shift = COUNT_BITS * self.slots[addr]
                vector = vector & ~(COUNT_MAX << shift) | (count & COUNT_MAX) << shift
                self.env.model.preload(addr, count)
            self.handle.value = vector

        self.env.at(self.env.edge + 1, load)
