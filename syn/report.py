#!/usr/bin/env python3
import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

CELL_BUDGET = 35000
TMR_BUDGET = 1.20

# Unit label, module, instance name in the top level
UNITS = [
    ("Input port", "wwk_input_port", "u_input"),
    ("Routing table", "wwk_route_table", "u_route_table"),
    ("Allocator", "wwk_allocator", "u_allocator"),
    ("Crossbar", "wwk_crossbar", "u_crossbar"),
    ("Output port", "wwk_output_port", "u_output"),
    ("Configuration port", "wwk_config_port", "u_config_port"),
    ("Time-code distributor", "wwk_timecode", "u_timecode"),
    ("Fault manager", "wwk_fault_manager", "u_fault_manager"),
]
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


def design_cells(build_dir, macros):
    modules = parse_cell_usage(build_dir / "flat" / "cells_flat.txt", macros)
    if len(modules) != 1:
        raise ReportError(f"{build_dir}: expected one flat module, found {len(modules)}")
    cells, macro_count, _ = next(iter(modules.values()))
    if macro_count != len(macros):
        raise ReportError(f"{build_dir}: {macro_count} macro instances, expected {len(macros)}")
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


# FLOPS OF THE TMR REGISTERS
def netlist_flops(path, flop_pattern):
    """(instance name, D net) of every flop instance."""
    flops = []
    text = read(path)
    for cell, name, pins in re.findall(r"\n\s*(\w+)\s+(\\\S+|\w+)\s*\((.*?)\);", text, re.S):
        if not re.match(flop_pattern, cell):
            continue
        data = re.search(r"\.D\(\s*([^()]*?)\s*\)", pins)
        flops.append((name.lstrip("\\"), data.group(1) if data else None))
    if not flops:
        raise ReportError(f"{path}: no flops found")
    return flops


def unit_of(instance):
    for part in instance.split("."):
        for label, _, name in UNITS:
            if part == name:
                return label
    return TOP_LABEL


def protected_bits(plain_flops):
    bits = defaultdict(int)
    for name, _ in plain_flops:
        if ".gen_plain.value_q" in name:
            bits[unit_of(name)] += 1
    return bits


def replica_groups(tmr_flops):
    """Replicas grouped by register bit: {(register, bit): {replica: D net}}."""
    groups = defaultdict(dict)
    for name, data in tmr_flops:
        match = re.match(r"(.*)\.gen_tmr\.replica_([abc])(\[\d+\])?(\$.*)?$", name)
        if match:
            groups[(match.group(1), match.group(3) or "")][match.group(2)] = data
    return groups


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


# REPORT
def main():
    parser = argparse.ArgumentParser(description="Summary of the synthesis runs")
    parser.add_argument("--dir", type=Path, required=True)
    parser.add_argument("--tmr", required=True, help="build with TMR")
    parser.add_argument("--plain", required=True, help="build without TMR")
    parser.add_argument("--top", default="wwk_router")
    parser.add_argument("--macro", action="append", default=None)
    parser.add_argument("--flop-pattern", default=r"DFF")
    parser.add_argument("--paths", type=int, default=12)
    parser.add_argument("--out", type=Path)
    args = parser.parse_args()
    if args.out:
        args.out.unlink(missing_ok=True)
    macros = args.macro or ["fakeram7_256x32"]
    tmr_dir = args.dir / args.tmr
    plain_dir = args.dir / args.plain
    out = []
    failed = []

    # Cells
    tmr_cells = design_cells(tmr_dir, macros)
    plain_cells = design_cells(plain_dir, macros)
    ratio = tmr_cells / plain_cells
    cell_verdict = "met" if tmr_cells < CELL_BUDGET else "MISSED"
    ratio_verdict = "met" if ratio <= TMR_BUDGET else "MISSED"
    out.append("Standard cells, table macro excluded (flat runs)")
    out.append(f"  {args.tmr:<10} {tmr_cells:7d}   budget under {CELL_BUDGET}: {cell_verdict}")
    out.append(f"  {args.plain:<10} {plain_cells:7d}")
    out.append(f"  ratio      {ratio:7.3f}   budget at most {TMR_BUDGET:.2f}: {ratio_verdict}")
    if ratio_verdict == "MISSED":
        out.append("  the TMR budget is a known miss, listed in the README, and does not fail this report")
    out.append("")
    if cell_verdict == "MISSED":
        failed.append(f"{tmr_cells} cells, the budget is under {CELL_BUDGET}")

    # Flops per protected bit
    tmr_flops = netlist_flops(tmr_dir / "flat" / "netlist.v", args.flop_pattern)
    plain_flops = netlist_flops(plain_dir / "flat" / "netlist.v", args.flop_pattern)
    bits = protected_bits(plain_flops)
    protected = sum(bits.values())
    groups = replica_groups(tmr_flops)
    replicas = sum(len(group) for group in groups.values())
    incomplete = [key for key, group in groups.items() if len(group) != 3]
    unshared = [key for key, group in groups.items()
                if len(group) == 3 and len(set(group.values())) != 1]
    if protected == 0:
        raise ReportError("no TMR register bits in the plain build")
    per_bit = replicas / protected
    out.append("TMR registers")
    out.append(f"  protected bits (plain build flops)   {protected}")
    out.append(f"  replica flops (TMR build)            {replicas}")
    out.append(f"  flops per protected bit              {per_bit:.3f}")
    out.append(f"  bits with a replica missing          {len(incomplete)}")
    out.append(f"  bits whose replicas load different D {len(unshared)}")
    cost = (tmr_cells - plain_cells) / protected
    out.append(f"  TMR cells per protected bit          {cost:.2f}")
    if len(groups) != protected or incomplete or per_bit != 3.0:
        failed.append("replicas were merged or lost")
    if unshared:
        failed.append("replicas of one bit load different nets, so their logic was copied")
    out.append("")

    # Cells and protected bits per unit
    tmr_units = unit_cells(tmr_dir, args.top, macros)
    plain_units = unit_cells(plain_dir, args.top, macros)
    tmr_bits = defaultdict(int)
    for register, _ in groups:
        tmr_bits[unit_of(register)] += 1
    out.append("Per unit (runs that keep the units; all instances together)")
    out.append(f"  {'unit':<22} {'inst':>4} {args.plain:>8} {args.tmr:>8} {'ratio':>6} "
               f"{'bits':>5} {'cells/bit':>9}")
    for label in [unit[0] for unit in UNITS] + [TOP_LABEL]:
        if label not in plain_units and label not in tmr_units:
            continue
        plain_count, instances = plain_units.get(label, [0, 0])
        tmr_count, _ = tmr_units.get(label, [0, 0])
        unit_ratio = f"{tmr_count / plain_count:6.2f}" if plain_count else f"{'-':>6}"
        unit_bits = bits.get(label, 0)
        if unit_bits != tmr_bits.get(label, 0):
            failed.append(f"{label}: {unit_bits} plain bits but {tmr_bits.get(label, 0)} "
                          "replica groups")
        cost = f"{(tmr_count - plain_count) / unit_bits:9.2f}" if unit_bits else f"{'-':>9}"
        out.append(f"  {label:<22} {instances:4d} {plain_count:8d} {tmr_count:8d} {unit_ratio} "
                   f"{unit_bits:5d} {cost}")
    out.append(f"  {'sum':<22} {'':4} {sum(v[0] for v in plain_units.values()):8d} "
               f"{sum(v[0] for v in tmr_units.values()):8d}")
    out.append("")

    # Setup timing
    out.append("Setup timing at the constraints' clock, worst path per start and end group")
    for label, build_dir in ((args.tmr, tmr_dir), (args.plain, plain_dir)):
        if timing_section(out, label, build_dir, args.paths) < 0:
            failed.append(f"negative setup slack in the {label} build")
        out.append("")

    for reason in failed:
        out.append(f"FAILED: {reason}")
    text = "\n".join(out) + "\n"
    print(text, end="")
    if args.out:
        args.out.write_text(text)
    return 1 if failed else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except ReportError as error:
        print(f"report.py: {error}", file=sys.stderr)
        sys.exit(1)
