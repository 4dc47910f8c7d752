class PinAccess:
    """Pin access of a block's harness for a cocotb environment. The class sets
    `outputs_in_reset`, and the instance provides `dut`, `written` and `fail`."""

    outputs_in_reset = ()

    def _check_reset_outputs(self):
        for name in self.outputs_in_reset:
            text = str(getattr(self.dut, name).value)
            if text.strip("0"):
                self.fail(f"{name} is {text} while reset is asserted")

    def _write(self, name, value):
        if self.written.get(name) != value:
            getattr(self.dut, name).value = value
            self.written[name] = value

    def _read(self, name):
        text = str(getattr(self.dut, name).value)
        try:
            return int(text, 2)
        except ValueError:
            self.fail(f"{name} is unknown ({text})")
