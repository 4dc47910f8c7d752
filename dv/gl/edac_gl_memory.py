from edac_backdoor import Memory

# The flat netlist keeps the macro's instance name as one escaped identifier.
MACRO = "\\gen_bank[{bank}].u_ram.gen_macro.u_macro "


class MacroMemory(Memory):
    """The stored words of every bank, through the arrays of the RAM macro models in the netlist,
    which has no RAM wrapper left."""

    def __init__(self, env):
        self.env = env
        self.config = env.config
        self.codewords = {}
        self.arrays = []
        for bank in range(self.config.banks):
            name = MACRO.format(bank=bank)
            try:
                array = env.dut.u_edac[name].memory
            except (AttributeError, KeyError, IndexError):
                raise AssertionError(f"no RAM macro model at u_edac.{name.strip()}") from None
            if len(array) != self.config.bank_words:
                raise AssertionError(f"{array._path} has {len(array)} words, the build has {self.config.bank_words}")
            self.arrays.append(array)


def use_macros(env):
    """Point the testbench's backdoor at the macros of the netlist."""
    env._memory = MacroMemory(env)
    return env._memory
