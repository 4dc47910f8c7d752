#!/usr/bin/env python3
import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

# Sections of the corner report: the delay and the path group of each check
CHECKS = {
    "setup": ("max", "clk_i"),
    "hold": ("min", "clk_i"),
    "recovery": ("max", "asynchronous"),
    "removal": ("min", "asynchronous"),
}
ASYNC_NOTES = ("recovery check", "removal check")

# Metrics of the flow's final report that the checks and the figures read
FINISH_METRICS = (
    "finish__timing__setup__ws",
    "finish__timing__hold__ws",
    "finish__timing__setup__tns",
    "finish__timing__hold__tns",
    "finish__timing__drv__max_slew",
    "finish__timing__drv__max_cap",
    "finish__timing__drv__max_fanout",
    "finish__design__instance__area",
    "finish__design__instance__area__stdcell",
    "finish__design__instance__count__stdcell",
    "finish__design__instance__count__class:tap_cell",
    "finish__design__instance__count__macros",
    "finish__design__instance__utilization",
    "finish__design__core__area",
)
ROUTE_METRICS = (
    "detailedroute__route__drc_errors",
    "detailedroute__antenna__violating__nets",
)

# Lines of a report_checks path
PATH_LINES = [
    re.compile(r"\s+\(.*\)$"),
    re.compile(r"\s*Delay\s+Time\s+Description$"),
    re.compile(r"-+$"),
    re.compile(r"\s*-?[\d.]+\s+-?[\d.]+\s+\S.*$"),
    re.compile(r"\s*-?[\d.]+\s+\S.*$"),
    re.compile(r"\s*$"),
]


class CheckError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise CheckError(f"missing report {path}")
    return path.read_text()


def metrics(path, names):
    try:
        data = json.loads(read(path))
    except json.JSONDecodeError as error:
        raise CheckError(f"{path}: not JSON ({error})") from None
    missing = [name for name in names if name not in data]
    if missing:
        raise CheckError(f"{path}: no {', '.join(missing)}")
    return {name: float(data[name]) for name in names}


# WORST PATH PER CORNER
def corner_paths(path):
    """{(corner, check): (slack, start, end)} from the report of the final hook."""
    sections = {}
    key = None
    point = None
    for number, line in enumerate(read(path).splitlines(), 1):
        where = f"{path}:{number}"
        header = re.match(r"=== corner (\S+) (\S+)$", line)
        if header:
            key = (header.group(1), header.group(2))
            if key[1] not in CHECKS:
                raise CheckError(f"{where}: unknown check {key[1]}")
            if key in sections:
                raise CheckError(f"{where}: second section for {key}")
            sections[key] = {}
            point = None
            continue
        if key is None:
            raise CheckError(f"{where}: text before the first section")
        if line.strip() == "No paths found.":
            raise CheckError(f"{where}: no path for corner {key[0]} {key[1]}")
        section = sections[key]
        ends = re.match(r"(Startpoint|Endpoint): (\S+)(?: \((.*)\))?$", line)
        note = re.match(r"\s+\((.*)\)$", line)
        group = re.match(r"Path Group: (\S+)$", line)
        kind = re.match(r"Path Type: (\S+)$", line)
        corner = re.match(r"Corner: (\S+)$", line)
        slack = re.match(r"\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)$", line)
        if ends:
            point = ends.group(1)
            if point in section:
                raise CheckError(f"{where}: second path in the section of corner {key[0]} {key[1]}")
            section[point] = ends.group(2)
            if ends.group(3) is not None:
                section[f"{point} note"] = ends.group(3)
            continue
        if note and point and f"{point} note" not in section:
            section[f"{point} note"] = note.group(1)
        elif group:
            section["group"] = group.group(1)
        elif kind:
            section["type"] = kind.group(1)
        elif corner:
            if corner.group(1) != key[0]:
                raise CheckError(f"{where}: corner {corner.group(1)} in the section of {key[0]}")
            section["corner"] = corner.group(1)
        elif slack:
            value = float(slack.group(1))
            if (value < 0) != (slack.group(2) == "VIOLATED"):
                raise CheckError(f"{where}: slack {value} marked {slack.group(2)}")
            section["slack"] = value
        elif not any(pattern.match(line) for pattern in PATH_LINES):
            raise CheckError(f"{where}: cannot parse '{line}'")
        point = None
    result = {}
    for corner in CORNERS:
        for check, (delay, group) in CHECKS.items():
            section = sections.get((corner, check))
            if section is None:
                raise CheckError(f"{path}: no section for corner {corner} {check}")
            fields = [name for name in ("Startpoint", "Endpoint", "Endpoint note", "group", "type",
                                        "corner", "slack") if name not in section]
            if fields:
                raise CheckError(f"{path}: corner {corner} {check} has no {', '.join(fields)}")
            if section["type"] != delay or section["group"] != group:
                raise CheckError(f"{path}: corner {corner} {check} holds a {section['type']} path of "
                                 f"group {section['group']}, not {delay} of {group}")
            asynchronous = section["Endpoint note"].startswith(ASYNC_NOTES)
            if asynchronous != (group == "asynchronous") or (
                    asynchronous and not section["Endpoint note"].startswith(f"{check} check")):
                raise CheckError(f"{path}: corner {corner} {check} ends at a "
                                 f"{section['Endpoint note']}")
            result[(corner, check)] = (section["slack"], section["Startpoint"], section["Endpoint"])
    return result


# ROUTED NETS
def wires(path):
    routed = None
    count = None
    names = []
    for number, line in enumerate(read(path).splitlines(), 1):
        total = re.match(r"routed nets (\d+)$", line)
        opened = re.match(r"open nets (\d+)$", line)
        name = re.match(r"open (\S+)$", line)
        if total:
            routed = int(total.group(1))
        elif opened:
            count = int(opened.group(1))
        elif name:
            names.append(name.group(1))
        else:
            raise CheckError(f"{path}:{number}: cannot parse '{line}'")
    if routed is None or count is None:
        raise CheckError(f"{path}: no count of routed or open nets")
    if count != len(names):
        raise CheckError(f"{path}: {count} open nets counted but {len(names)} named")
    if routed == 0:
        raise CheckError(f"{path}: no routed net")
    return routed, names


# ROUTER DRC
def drc_markers(path):
    text = read(path)
    markers = 0
    for number, line in enumerate(text.splitlines(), 1):
        if line.startswith("violation type:"):
            markers += 1
        elif not re.match(r"\s+\S", line) and line.strip():
            raise CheckError(f"{path}:{number}: cannot parse '{line}'")
    return markers


def main():
    parser = argparse.ArgumentParser(description="Sign-off checks on the reports of the layout flow")
    parser.add_argument("--reports", type=Path, required=True, help="the flow's reports folder")
    parser.add_argument("--logs", type=Path, required=True, help="the flow's logs folder")
    parser.add_argument("--macros", type=int, required=True, help="RAM macros the block must hold")
    parser.add_argument("--out", type=Path)
    args = parser.parse_args()
    if args.out:
        args.out.unlink(missing_ok=True)

    finish = metrics(args.logs / "6_report.json", FINISH_METRICS)
    route = metrics(args.logs / "5_2_route.json", ROUTE_METRICS)
    paths = corner_paths(args.reports / "6_corners.rpt")
    routed, open_nets = wires(args.reports / "6_wires.rpt")
    markers = drc_markers(args.reports / "5_route_drc.rpt")

    out = []
    failed = []

    # Timing
    out.append("Worst path per corner and check (ps)")
    out.append(f"  {'corner':<6} {'check':<8} {'slack':>8}  start -> end")
    for (corner, check), (slack, start, end) in paths.items():
        out.append(f"  {corner:<6} {check:<8} {slack:8.2f}  {start} -> {end}")
        if slack < 0:
            failed.append(f"negative {check} slack at {corner}: {slack:.2f} ps, {start} -> {end}")

    # The flow's metrics take recovery as setup and removal as hold.
    for metric, checks in (("setup", ("setup", "recovery")), ("hold", ("hold", "removal"))):
        worst = min(paths[(corner, check)][0] for corner in CORNERS for check in checks)
        value = finish[f"finish__timing__{metric}__ws"]
        if abs(worst - value) > 0.01:
            raise CheckError(f"worst {' and '.join(checks)} slack over the corners is {worst:.2f} ps, "
                             f"the flow's {metric} metric {value:.2f} ps")
        if finish[f"finish__timing__{metric}__tns"] < 0:
            failed.append(f"total negative {metric} slack {finish[f'finish__timing__{metric}__tns']:.2f} ps")
    out.append("")

    # Electrical rules
    for name, label in (("max_slew", "slew"), ("max_cap", "capacitance"), ("max_fanout", "fanout")):
        count = int(finish[f"finish__timing__drv__{name}"])
        out.append(f"{label.capitalize() + ' limit violations':<30}{count}")
        if count:
            failed.append(f"{count} {label} limit violations")

    # Routing
    drc = int(route["detailedroute__route__drc_errors"])
    antenna = int(route["detailedroute__antenna__violating__nets"])
    out.append(f"{'Router DRC violations':<30}{drc} (report {markers})")
    out.append(f"{'Antenna violating nets':<30}{antenna}")
    out.append(f"{'Routed signal nets':<30}{routed}, open {len(open_nets)}")
    if drc or markers:
        failed.append(f"{max(drc, markers)} router DRC violations")
    if antenna:
        failed.append(f"{antenna} nets with antenna violations")
    if open_nets:
        failed.append(f"{len(open_nets)} nets without wires, such as {open_nets[0]}")
    out.append("")

    # Size
    cells = int(finish["finish__design__instance__count__stdcell"])
    taps = int(finish["finish__design__instance__count__class:tap_cell"])
    out.append(f"{'Standard cells, fill excluded':<30}{cells} ({taps} taps)")
    macros = int(finish["finish__design__instance__count__macros"])
    out.append(f"{'Macros':<30}{macros} (expected {args.macros})")
    if macros != args.macros:
        failed.append(f"{macros} macros placed, {args.macros} expected")
    out.append(f"{'Cell area':<30}{finish['finish__design__instance__area']:.1f} um2 "
               f"({finish['finish__design__instance__area__stdcell']:.1f} standard cells)")
    out.append(f"{'Core area':<30}{finish['finish__design__core__area']:.1f} um2, "
               f"utilization {100 * finish['finish__design__instance__utilization']:.1f} %")
    out.append("")

    for reason in failed:
        out.append(f"FAILED: {reason}")
    if not failed:
        checks = list(CHECKS)
        out.append("PASSED: every net routed, no router DRC violation, no negative "
                   + ", ".join(checks[:-1]) + f" or {checks[-1]} slack at " + " or ".join(CORNERS))
    text = "\n".join(out) + "\n"
    print(text, end="")
    if args.out:
        args.out.write_text(text)
    return 1 if failed else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except CheckError as error:
        print(f"check.py: {error}", file=sys.stderr)
        sys.exit(1)
