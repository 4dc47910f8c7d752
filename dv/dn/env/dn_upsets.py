import os

from upsets import find_protected

NO_TMR = "WWK_TMR_OFF" in os.environ.get("DV_DEFINES", "").split()
NO_TMR_REASON = "the build without TMR has no replica to upset"
TAG_BITS = 24


def stand_down(dut):
    """Stand the twin filter's checker down until the next reset, since a flip leaves its shadow behind."""
    try:
        scope = dut.u_dual_net.u_filter
    except AttributeError:
        return  # a netlist keeps no filter scope and no checker
    scope.u_filter_check.stand_down.value = 1


def flip_at(env, cycle, target, flip):
    """Schedule a deliberate flip of the register named `target`. A flip inside the twin filter
    stands its checker down in the same cycle, and a flip elsewhere leaves the checker live."""
    if "u_filter" in target.split("."):
        env.at(cycle, lambda: (stand_down(env.dut), flip()))
    else:
        env.at(cycle, flip)


class TagField:
    """The tag of the copy a receiver is taking, inside one of its TMR registers."""

    def __init__(self, register, offset):
        self.register = register
        self.offset = offset

    @property
    def name(self):
        return f"{self.register.name}[{self.offset + TAG_BITS - 1}:{self.offset}]"

    def read(self, replica=0):
        return self.register.read(replica) >> self.offset & (1 << TAG_BITS) - 1

    def flip(self, replica, bit):
        self.register.flip(replica, self.offset + bit)


def find_tag(dut, net, tag):
    """Locate `tag` (source and sequence number) in the TMR registers of receiver `net` while a copy
    with that tag arrives. It must appear at exactly one place."""
    registers = [register for register in find_protected(dut).tmr if f"gen_net[{net}].u_rx." in register.path]
    if not registers:
        try:
            scope = dut.u_dual_net.gen_net[net].u_rx
            registers = [register for register in find_protected(scope).tmr]
        except (AttributeError, IndexError):
            pass
    places = []
    for register in registers:
        value = register.read(0)
        for offset in range(register.width - TAG_BITS + 1):
            if value >> offset & (1 << TAG_BITS) - 1 == tag:
                places.append(TagField(register, offset))
    if len(places) != 1:
        raise AssertionError(f"tag {tag:#08x} found at {[place.name for place in places]} among the TMR registers "
                             f"of receiver {net}: {[register.path for register in registers]}")
    return places[0]
