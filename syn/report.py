#!/usr/bin/env python3
import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

CELL_BUDGET = 35000
TMR_BUDGET = 1.20
FLAG_TREE_INPUTS = 5  # widest OR or AND cell of the library that the flag trees may use

# Unit label, module, instance name in the top level, for each block
ROUTER_UNITS = [
    ("Input port", "wwk_input_port", "u_input"),
    ("Routing table", "wwk_route_table", "u_route_table"),
    ("Allocator", "wwk_allocator", "u_allocator"),
    ("Crossbar", "wwk_crossbar", "u_crossbar"),
    ("Output port", "wwk_output_port", "u_output"),
    ("Configuration port", "wwk_config_port", "u_config_port"),
    ("Time-code distributor", "wwk_timecode", "u_timecode"),
    ("Fault manager", "wwk_fault_manager", "u_fault_manager"),
]
DUAL_NET_UNITS = [
    ("Transmitter", "wwk_dn_tx", "u_tx"),
    ("Link out", "wwk_dn_link_out", "u_link_out"),
    ("Receiver", "wwk_dn_rx", "u_rx"),
    ("Twin filter", "wwk_dn_filter", "u_filter"),
    ("Host merge", "wwk_dn_merge", "u_merge"),
    ("Registers", "wwk_dn_regs", "u_regs"),
]
EDAC_UNITS = [
    ("Issue stage", "wwk_edac_issue", "u_issue"),
    ("Decode", "wwk_edac_decode", "u_decode"),
    ("Scrubber", "wwk_edac_scrub", "u_scrub"),
    ("Response buffer", "wwk_edac_rsp", "u_rsp"),
    ("Registers", "wwk_edac_regs", "u_regs"),
]
BLOCK_UNITS = {"wwk_router": ROUTER_UNITS, "wwk_dual_net": DUAL_NET_UNITS, "wwk_edac": EDAC_UNITS}
UNITS = ROUTER_UNITS
TOP_LABEL = "Top-level wiring"


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    text = path.read_text()
    if not text.strip():
        raise ReportError(f"empty {path}")
    return text


# CELL USAGE
def parse_cell_usage(path, macros):
    """Cells by module: {module: (own cells, own macros, {submodule: count})}."""
    modules = {}
    name = None
    in_submodules = False
    for line in read(path).splitlines():
        header = re.match(r"=== (.+) ===$", line)
        if header:
            name = header.group(1)
            modules[name] = [None, 0, {}]
            in_submodules = False
            continue
        if name is None:
            continue
        if re.match(r"\s*\d+\s+-\s+submodules\s*$", line):
            in_submodules = True
            continue
        total = re.match(r"\s*(\d+)\s+[\d.]+\s+cells\s*$", line)
        if total:
            modules[name][0] = int(total.group(1))
            continue
        cell = re.match(r"\s*(\d+)\s+[\d.]+\s+(\S+)\s*$", line)
        if cell and cell.group(2) in macros:
            modules[name][1] += int(cell.group(1))
            continue
        sub = re.match(r"\s*(\d+)\s+-\s+(\S+)\s*$", line)
        if sub and in_submodules:
            modules[name][2][sub.group(2)] = int(sub.group(1))
    for name, (cells, _, _) in modules.items():
        if cells is None:
            raise ReportError(f"{path}: no cell total for {name}")
    return modules


def design_cells(build_dir, macros, expected):
    modules = parse_cell_usage(build_dir / "flat" / "cells_flat.txt", macros)
    if len(modules) != 1:
        raise ReportError(f"{build_dir}: expected one flat module, found {len(modules)}")
    cells, macro_count, _ = next(iter(modules.values()))
    if macro_count != expected:
        raise ReportError(f"{build_dir}: {macro_count} macro instances, expected {expected}")
    return cells - macro_count


def unit_cells(build_dir, top, macros):
    """Standard cells and instance count per unit module, from the run that keeps the units."""
    modules = parse_cell_usage(build_dir / "units" / "cells.txt", macros)
    if top not in modules:
        raise ReportError(f"{build_dir}/units: no block for {top}")
    result = {TOP_LABEL: [modules[top][0] - modules[top][1], 1]}
    total = result[TOP_LABEL][0]
    for sub, count in modules[top][2].items():
        base = re.sub(r"(__[0-9a-f]+|\$v?\d+)$", "", sub)
        labels = [label for label, module, _ in UNITS if module == base]
        if not labels or sub not in modules:
            raise ReportError(f"{build_dir}/units: unknown submodule {sub}")
        cells = (modules[sub][0] - modules[sub][1]) * count
        entry = result.setdefault(labels[0], [0, 0])
        entry[0] += cells
        entry[1] += count
        total += cells
    hierarchy = modules.get("design hierarchy")
    if hierarchy is None:
        raise ReportError(f"{build_dir}/units: no design hierarchy total")
    if total != hierarchy[0] - hierarchy[1]:
        raise ReportError(f"{build_dir}/units: units add up to {total}, hierarchy says "
                          f"{hierarchy[0] - hierarchy[1]}")
    return result


# NETLIST
OUTPUT_PINS = {"Y", "QN", "Q", "CON", "SN"}
XOR_CELL = re.compile(r"X(N)?OR2")
MAJ_CELL = re.compile(r"MAJ")


def netlist_cells(path):
    """Every instance as (cell, instance name, {pin: net}), and the input buses of the top."""
    text = read(path)
    cells = []
    for cell, name, pins in re.findall(r"\n\s*(\w+)\s+(\\\S+|\w+)\s*\((.*?)\);", text, re.S):
        if cell in ("module", "input", "output", "wire"):
            continue
        connections = dict(re.findall(r"\.(\w+)\(\s*([^()]*?)\s*\)", pins))
        cells.append((cell, name.lstrip("\\"), connections))
    if not cells:
        raise ReportError(f"{path}: no cell instances found")
    inputs = [name.strip() for names in re.findall(r"^\s*input\s+(?:\[[^]]*\]\s*)?([\w\s,]+);",
                                                     text, re.M)
              for name in names.split(",")]
    if not inputs:
        raise ReportError(f"{path}: no input ports found")
    return cells, inputs


def netlist_flops(cells, flop_pattern):
    """(instance name, D net) of every flop instance."""
    flops = [(name, pins.get("D")) for cell, name, pins in cells if re.match(flop_pattern, cell)]
    if not flops:
        raise ReportError("no flops found in the netlist")
    return flops


def unit_of(instance):
    for part in instance.split("."):
        for label, _, name in UNITS:
            if part == name:
                return label
    return TOP_LABEL


def flop_base(name):
    """Instance name without the suffix that synthesis appends to a flop."""
    return re.sub(r"\$\S*$", "", name)


def protected_bits(plain_flops):
    """TMR register bits of the plain build: {register: bits}."""
    bits = defaultdict(int)
    for name, _ in plain_flops:
        match = re.match(r"(.*)\.gen_plain\.value_q(\[\d+\])?$", flop_base(name))
        if match:
            bits[match.group(1)] += 1
    return bits


def parity_registers(flops):
    """Parity registers: {register: value bits}, and the registers that hold a parity flop."""
    values = defaultdict(int)
    parity = defaultdict(int)
    for name, _ in flops:
        base = flop_base(name)
        match = re.match(r"(.*)\.value_q(\[\d+\])?$", base)
        if match and not match.group(1).endswith(".gen_plain"):
            values[match.group(1)] += 1
        match = re.match(r"(.*)\.gen_parity\.parity_q$", base)
        if match:
            parity[match.group(1)] += 1
    return values, parity


def replica_groups(tmr_flops):
    """Replicas grouped by register bit: {(register, bit): {replica: D net}}."""
    groups = defaultdict(dict)
    for name, data in tmr_flops:
        match = re.match(r"(.*)\.gen_tmr\.replica_([abc])(\[\d+\])?$", flop_base(name))
        if match:
            groups[(match.group(1), match.group(3) or "")][match.group(2)] = data
    return groups


def output_nets(cell, name, pins):
    nets = [net for pin, net in pins.items() if pin in OUTPUT_PINS]
    if not nets:
        raise ReportError(f"netlist: cannot tell the output of {cell} {name}")
    return nets


def vote_and_flag_cells(cells, flop_pattern):
    """Votes and disagreement flags of the TMR registers in the netlist.

    Returns the replica bits, those that have a majority cell of their own, and the flag cells by
    the registers they read: {frozenset(registers): [cell]}. A flag cell reads nothing but replica
    outputs, votes and other flag cells, and at least one replica output or flag cell.
    """
    replica_net = {}
    group_nets = defaultdict(set)
    for cell, name, pins in cells:
        if not re.match(flop_pattern, cell):
            continue
        match = re.match(r"(.*)\.gen_tmr\.replica_([abc])(\[\d+\])?$", flop_base(name))
        if not match:
            continue
        outputs = [pins[pin] for pin in ("QN", "Q") if pin in pins]
        if len(outputs) != 1:
            raise ReportError(f"netlist: replica flop {name} has no single output")
        replica_net[outputs[0]] = match.group(1)
        group_nets[(match.group(1), match.group(3) or "")].add(outputs[0])

    # Votes: a majority cell that reads exactly the three replicas of one bit
    by_inputs = {frozenset(nets): key for key, nets in group_nets.items()}
    voted = set()
    vote_cells = set()
    vote_net = {}
    for index, (cell, name, pins) in enumerate(cells):
        if MAJ_CELL.match(cell):
            key = by_inputs.get(frozenset(net for pin, net in pins.items()
                                          if pin not in OUTPUT_PINS))
            if key is not None:
                voted.add(key)
                vote_cells.add(index)
                for net in output_nets(cell, name, pins):
                    vote_net[net] = key[0]

    # Flags: grow the set of cells that read only replicas, votes and flag cells
    loads = defaultdict(list)
    waiting = {}
    for index, (cell, name, pins) in enumerate(cells):
        if index in vote_cells or re.match(flop_pattern, cell):
            continue
        inputs = [net for pin, net in pins.items() if pin not in OUTPUT_PINS]
        waiting[index] = len(inputs)
        for net in inputs:
            loads[net].append(index)
    support = {net: frozenset([register])
               for net, register in list(replica_net.items()) + list(vote_net.items())}
    pending = list(support)
    reads = defaultdict(set)
    tainted = set()
    flag_cells = defaultdict(list)
    while pending:
        net = pending.pop()
        for index in loads.get(net, []):
            waiting[index] -= 1
            reads[index] |= support[net]
            if net not in vote_net:
                tainted.add(index)
            if waiting[index] == 0 and index in tainted:
                cell, name, pins = cells[index]
                flag_cells[frozenset(reads[index])].append(cell)
                for out in output_nets(cell, name, pins):
                    support[out] = frozenset(reads[index])
                    pending.append(out)
    return set(group_nets), voted, flag_cells


def tree_cells(inputs):
    """Gates of an OR tree of FLAG_TREE_INPUTS-input cells over `inputs` signals."""
    return -(-(inputs - 1) // (FLAG_TREE_INPUTS - 1)) if inputs > 1 else 0


def flag_budget(width):
    """Cells of one register's pair signals: two XOR a bit and two OR trees."""
    return 2 * width + 2 * tree_cells(width)


# SETUP TIMING
def normalise(point):
    point = re.sub(r"/\w+$", "", point)
    point = re.sub(r"\$.*$", "", point)
    point = re.sub(r"replica_[abc]", "replica_*", point)
    return re.sub(r"\[\d+\]", "[*]", point)


def display(point):
    return re.sub(r"\$\S*$", "", point)


def parse_results(path):
    text = read(path)
    worst = re.search(r"^worst slack\s+(-?[\d.]+)", text, re.M)
    tns = re.search(r"^total negative slack\s+(-?[\d.]+)", text, re.M)
    if not worst or not tns:
        raise ReportError(f"{path}: no worst or total negative slack")
    return float(worst.group(1)), float(tns.group(1))


def parse_ends(path):
    ends = []
    for line in read(path).splitlines():
        match = re.match(r"Endpoint (\S+), slack (-?[\d.]+), from (\S+)$", line)
        if not match:
            raise ReportError(f"{path}: cannot parse '{line}'")
        ends.append((match.group(3), match.group(1), float(match.group(2))))
    return ends


def parse_paths(path):
    """Worst path per start and end group: (slack, levels, start, end)."""
    paths = {}
    blocks = re.split(r"\n(?=Endpoint )", read(path))
    for block in blocks:
        end = re.match(r"Endpoint (\S+), slack (-?[\d.]+)", block)
        start = re.search(r"^Startpoint (\S+),", block, re.M)
        if not end or not start:
            raise ReportError(f"{path}: cannot parse a path block")
        levels = len(re.findall(r"^.*\S+ -> \S+ \(\S+\)", block, re.M))
        key = (normalise(start.group(1)), normalise(end.group(1)))
        slack = float(end.group(2))
        if key not in paths or slack < paths[key][0]:
            paths[key] = (slack, levels, start.group(1), end.group(1))
    return paths


def estimate_slack(path):
    slacks = [float(value) for value in re.findall(r"^Path from .*slack (-?[\d.]+)$",
                                                   read(path), re.M)]
    if not slacks:
        raise ReportError(f"{path}: no estimated path")
    return min(slacks)


def timing_section(out, label, build_dir, count):
    worst, tns = parse_results(build_dir / "flat" / "results.txt")
    ends = parse_ends(build_dir / "flat" / "setup_ends.txt")
    paths = parse_paths(build_dir / "flat" / "setup_paths.txt")
    estimate = estimate_slack(build_dir / "flat" / "estimate.txt")
    failing = [end for end in ends if end[2] < 0]
    more = "at least " if ends and ends[-1][2] < 0 else ""
    out.append(f"{label}: worst setup slack {worst:.1f} ps, total {tns:.1f} ps, "
               f"{more}{len(failing)} failing endpoints (ideal clock, before repair); "
               f"layout estimate {estimate:.1f} ps")
    groups = {}
    for start, end, slack in ends:
        key = (normalise(start), normalise(end))
        entry = groups.setdefault(key, [slack, 0, start, end])
        entry[1] += slack < 0
        if slack < entry[0]:
            entry[:] = [slack, entry[1], start, end]
    rows = sorted(groups.items(), key=lambda item: item[1][0])[:count]
    out.append(f"  {'slack ps':>9}  {'levels':>6}  {'fail':>5}  start -> end")
    for key, (slack, failing_ends, start, end) in rows:
        levels = f"{paths[key][1]:6d}" if key in paths else f"{'-':>6}"
        out.append(f"  {slack:9.1f}  {levels}  {failing_ends:5d}  "
                   f"{display(start)} -> {display(end)}")
    return worst


# PATHS FROM INPUT PORTS TO OUTPUT PORTS
def bus_of(port):
    return re.sub(r"\[\d+\]$", "", port)


def parse_port_paths(path, inputs):
    """Start and end bus of every path from an input port to an output port."""
    sections = {}
    bus = None
    for line in read(path).splitlines():
        heading = re.match(r"From (\S+)$", line)
        if heading:
            bus = heading.group(1)
            if bus in sections:
                raise ReportError(f"{path}: {bus} appears twice")
            sections[bus] = None
            continue
        if bus is None:
            raise ReportError(f"{path}: cannot parse '{line}' before the first section")
        if line == "no path is found" and sections[bus] is None:
            sections[bus] = set()
            continue
        end = re.match(r"Endpoint (\S+), slack -?[\d.]+, from (\S+)$", line)
        if not end or bus_of(end.group(2)) != bus or sections[bus] == set():
            raise ReportError(f"{path}: cannot parse '{line}' under {bus}")
        if sections[bus] is None:
            sections[bus] = set()
        sections[bus].add((bus, bus_of(end.group(1))))
    missing = sorted(set(inputs) - set(sections))
    if missing:
        raise ReportError(f"{path}: no section for the inputs {', '.join(missing)}")
    empty = sorted(bus for bus, paths in sections.items() if paths is None)
    if empty:
        raise ReportError(f"{path}: nothing under {', '.join(empty)}")
    return set().union(*sections.values())


# KNOWN MISSES
def read_known(path):
    """{key: reason} from lines of a key and a reason, with comments after #."""
    known = {}
    for number, line in enumerate(read(path).splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        match = re.match(r"(\S+)\s+(\S.*?)\s*$", line)
        if not match or match.group(1) in known:
            raise ReportError(f"{path}:{number}: expected a new key and a reason, got '{line}'")
        known[match.group(1)] = match.group(2)
    return known


class Verdicts:
    """Budgets judged against the known misses."""

    def __init__(self, known):
        self.known = known
        self.judged = set()
        self.failed = []

    def judge(self, key, missed, text):
        self.judged.add(key)
        if not missed:
            if key in self.known:
                self.failed.append(f"{key} is listed as a known miss but is met, so its line "
                                   "must go")
            return "met"
        if key in self.known:
            return f"KNOWN MISS ({self.known[key]})"
        self.failed.append(f"{key}: {text}")
        return "MISSED"

    def close(self):
        for key in sorted(set(self.known) - self.judged):
            self.failed.append(f"{key} is listed as a known miss but no longer occurs")


# REPORT
def main():
    parser = argparse.ArgumentParser(description="Summary of the synthesis runs")
    parser.add_argument("--dir", type=Path, required=True)
    parser.add_argument("--tmr", required=True, help="build with TMR")
    parser.add_argument("--plain", required=True, help="build without TMR")
    parser.add_argument("--known", type=Path, required=True, help="known misses")
    parser.add_argument("--top", default="wwk_router")
    parser.add_argument("--macro", action="append", default=None)
    parser.add_argument("--macro-count", type=int, default=1, help="macro instances in the block")
    parser.add_argument("--flop-pattern", default=r"DFF")
    parser.add_argument("--paths", type=int, default=12)
    parser.add_argument("--out", type=Path)
    args = parser.parse_args()
    global UNITS
    if args.top not in BLOCK_UNITS:
        raise ReportError(f"no unit table for {args.top}")
    UNITS = BLOCK_UNITS[args.top]
    if args.out:
        args.out.unlink(missing_ok=True)
    macros = args.macro or ["fakeram7_256x32", "fakeram7_2048x39"]
    tmr_dir = args.dir / args.tmr
    plain_dir = args.dir / args.plain
    verdicts = Verdicts(read_known(args.known))
    out = []
    failed = []

    # Cells
    tmr_cells = design_cells(tmr_dir, macros, args.macro_count)
    plain_cells = design_cells(plain_dir, macros, args.macro_count)
    ratio = tmr_cells / plain_cells
    cell_verdict = verdicts.judge("cell_budget", tmr_cells >= CELL_BUDGET,
                                  f"{tmr_cells} cells, the budget is under {CELL_BUDGET}")
    ratio_verdict = verdicts.judge("tmr_ratio", ratio > TMR_BUDGET,
                                   f"TMR build {ratio:.3f} times the plain build, the budget is "
                                   f"at most {TMR_BUDGET:.2f}")
    out.append("Standard cells, macros excluded (flat runs)")
    out.append(f"  {args.tmr:<10} {tmr_cells:7d}   budget under {CELL_BUDGET}: {cell_verdict}")
    out.append(f"  {args.plain:<10} {plain_cells:7d}")
    out.append(f"  ratio      {ratio:7.3f}   budget at most {TMR_BUDGET:.2f}: {ratio_verdict}")
    out.append("")

    # Flops per protected bit
    tmr_netlist, tmr_inputs = netlist_cells(tmr_dir / "flat" / "netlist.v")
    plain_netlist, plain_inputs = netlist_cells(plain_dir / "flat" / "netlist.v")
    tmr_flops = netlist_flops(tmr_netlist, args.flop_pattern)
    plain_flops = netlist_flops(plain_netlist, args.flop_pattern)
    widths = protected_bits(plain_flops)
    plain_protected = sum(widths.values())
    groups = replica_groups(tmr_flops)
    # A TMR bit may be constant without TMR (a disagreement cause has no source there), so the
    # replica groups of the TMR build are the protected bits, and the plain build may hold fewer.
    protected = len(groups)
    replicas = sum(len(group) for group in groups.values())
    incomplete = [key for key, group in groups.items() if len(group) != 3]
    unshared = [key for key, group in groups.items()
                if len(group) == 3 and len(set(group.values())) != 1]
    if protected == 0 or plain_protected == 0:
        raise ReportError("no TMR register bits in one of the builds")
    per_bit = replicas / protected
    out.append("TMR registers")
    out.append(f"  protected bits (replica groups)      {protected}")
    out.append(f"  the same registers in the plain build {plain_protected}")
    out.append(f"  replica flops (TMR build)            {replicas}")
    out.append(f"  flops per protected bit              {per_bit:.3f}")
    out.append(f"  bits with a replica missing          {len(incomplete)}")
    out.append(f"  bits whose replicas load different D {len(unshared)}")
    cost = (tmr_cells - plain_cells) / protected
    out.append(f"  TMR cells per protected bit          {cost:.2f}")
    if plain_protected > protected or incomplete or per_bit != 3.0:
        failed.append("replicas were merged or lost")
    if unshared:
        failed.append("replicas of one bit load different nets, so their logic was copied")
    out.append("")

    # Votes and disagreement flags
    bits, voted, flag_cells = vote_and_flag_cells(tmr_netlist, args.flop_pattern)
    unvoted = sorted(bits - voted)
    register_widths = defaultdict(int)
    for register, _ in bits:
        register_widths[register] += 1
    over = []
    own_xor = own_cells = budget_cells = 0
    for register, width in sorted(register_widths.items()):
        cells = flag_cells.get(frozenset([register]), [])
        xors = sum(1 for cell in cells if XOR_CELL.match(cell))
        limit_cells = flag_budget(width)
        own_xor += xors
        own_cells += len(cells)
        budget_cells += limit_cells
        if len(cells) > limit_cells:
            over.append(f"{register} ({width} bits: {len(cells)} cells, {xors} of them XOR, "
                        f"budget {limit_cells})")
    # Synthesis may build the pair trees of several registers as one tree, so the cells that
    # combine registers share the trees' budget with the registers' own cells.
    shared = sum(len(cells) for support, cells in flag_cells.items() if len(support) > 1)
    shared_budget = 2 * tree_cells(len(register_widths))
    pooled = own_cells + shared
    pooled_budget = budget_cells + shared_budget
    vote_verdict = verdicts.judge("vote_cells", bool(unvoted),
                                  f"{len(unvoted)} of {len(bits)} votes not on a majority cell, "
                                  f"the first {', '.join(r + b for r, b in unvoted[:3])}")
    flag_verdict = verdicts.judge("flag_cells", bool(over) or pooled > pooled_budget,
                                  f"{len(over)} registers over their flag budget, "
                                  f"{pooled} flag cells in all against {pooled_budget}; "
                                  f"{'; '.join(over[:3])}")
    out.append(f"Votes and disagreement flags ({args.tmr} netlist)")
    out.append(f"  votes on a majority cell             {len(voted)} of {len(bits)}: "
               f"{vote_verdict}")
    out.append(f"  majority cells per protected bit     {len(voted) / protected:.2f}")
    out.append(f"  flag cells of one register           {own_cells} (budget {budget_cells}), "
               f"{own_xor} of them XOR or XNOR")
    out.append(f"  cells combining several registers    {shared} (alone {shared_budget})")
    out.append(f"  flag cells in all                    {pooled} (budget {pooled_budget})")
    out.append(f"  registers over their flag budget     {len(over)}: {flag_verdict}")
    for line in over[:args.paths]:
        out.append(f"    {line}")
    out.append(f"  flag cells per protected bit         "
               f"{(own_cells + shared) / protected:.2f}")
    out.append("")

    # Parity registers
    tmr_values, tmr_parity = parity_registers(tmr_flops)
    plain_values, plain_parity = parity_registers(plain_flops)
    if plain_parity:
        failed.append(f"{len(plain_parity)} parity flops in the {args.plain} build")
    no_parity = sorted(set(tmr_values) - set(tmr_parity))
    stray = sorted(set(tmr_parity) - set(tmr_values))
    extra = sorted(register for register, count in tmr_parity.items() if count != 1)
    changed = sorted(register for register in set(tmr_values) | set(plain_values)
                     if tmr_values.get(register) != plain_values.get(register))
    out.append("Parity registers")
    out.append(f"  {'registers, ' + args.tmr + ' build':<37}{len(tmr_values)}")
    out.append(f"  {'value bits, ' + args.tmr + ' build':<37}{sum(tmr_values.values())}")
    out.append(f"  registers without their parity flop  {len(no_parity)}")
    out.append(f"  parity flops without a register      {len(stray)}")
    out.append(f"  registers whose width differs        {len(changed)}")
    if no_parity:
        failed.append(f"parity flop missing in {', '.join(no_parity[:3])}")
    if stray or extra:
        failed.append(f"parity flops without one register: {', '.join((stray + extra)[:3])}")
    if changed:
        failed.append(f"parity registers differ between the builds: {', '.join(changed[:3])}")
    out.append("")

    # Cells and protected bits per unit
    tmr_units = unit_cells(tmr_dir, args.top, macros)
    plain_units = unit_cells(plain_dir, args.top, macros)
    tmr_bits = defaultdict(int)
    for register, _ in groups:
        tmr_bits[unit_of(register)] += 1
    plain_bits = defaultdict(int)
    for register, width in widths.items():
        plain_bits[unit_of(register)] += width
    parity_bits = defaultdict(int)
    for register, width in tmr_values.items():
        parity_bits[unit_of(register)] += width
    out.append("Per unit (runs that keep the units; all instances together)")
    out.append(f"  {'unit':<22} {'inst':>4} {args.plain:>8} {args.tmr:>8} {'ratio':>6} "
               f"{'TMR':>5} {'parity':>6} {'cells/bit':>9}")
    for label in [unit[0] for unit in UNITS] + [TOP_LABEL]:
        if label not in plain_units and label not in tmr_units:
            continue
        plain_count, instances = plain_units.get(label, [0, 0])
        tmr_count, _ = tmr_units.get(label, [0, 0])
        unit_ratio = f"{tmr_count / plain_count:6.2f}" if plain_count else f"{'-':>6}"
        unit_bits = plain_bits.get(label, 0)
        if unit_bits > tmr_bits.get(label, 0):
            failed.append(f"{label}: {unit_bits} plain bits but {tmr_bits.get(label, 0)} "
                          "replica groups")
        unit_bits = tmr_bits.get(label, 0)
        protected_unit = unit_bits + parity_bits.get(label, 0)
        cost = (f"{(tmr_count - plain_count) / protected_unit:9.2f}" if protected_unit
                else f"{'-':>9}")
        out.append(f"  {label:<22} {instances:4d} {plain_count:8d} {tmr_count:8d} {unit_ratio} "
                   f"{unit_bits:5d} {parity_bits.get(label, 0):6d} {cost}")
    out.append(f"  {'sum':<22} {'':4} {sum(v[0] for v in plain_units.values()):8d} "
               f"{sum(v[0] for v in tmr_units.values()):8d}")
    out.append("")

    # Paths from input ports to output ports
    out.append("Paths from an input port to an output port (flat runs)")
    port_paths = set()
    for label, build_dir, inputs in ((args.tmr, tmr_dir, tmr_inputs),
                                     (args.plain, plain_dir, plain_inputs)):
        found = parse_port_paths(build_dir / "flat" / "port_paths.txt", inputs)
        out.append(f"  {label}: {len(found)} pairs of buses")
        port_paths |= found
    for start, end in sorted(port_paths):
        verdict = verdicts.judge(f"port_path:{start}->{end}", True,
                                 f"combinational path from {start} to {end}")
        out.append(f"  {start} -> {end}: {verdict}")
    out.append("")

    # Setup timing
    out.append("Setup timing at the constraints' clock, worst path per start and end group")
    for label, build_dir in ((args.tmr, tmr_dir), (args.plain, plain_dir)):
        worst = timing_section(out, label, build_dir, args.paths)
        verdict = verdicts.judge(f"setup_slack:{label}", worst < 0,
                                 f"negative setup slack in the {label} build")
        out.append(f"  verdict: {verdict}")
        out.append("")

    verdicts.close()
    for reason in failed + verdicts.failed:
        out.append(f"FAILED: {reason}")
    text = "\n".join(out) + "\n"
    print(text, end="")
    if args.out:
        args.out.write_text(text)
    return 1 if failed or verdicts.failed else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except ReportError as error:
        print(f"report.py: {error}", file=sys.stderr)
        sys.exit(1)
