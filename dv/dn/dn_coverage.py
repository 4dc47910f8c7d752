"""Line and branch coverage and cover points of the dual-network interface from a merged Verilator coverage file."""

import argparse
import collections
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from coverage import load_waivers, parse_points, waived  # noqa: E402

# shared units that the interface instantiates
SHARED = ("wwk_tmr_reg.sv", "wwk_parity_reg.sv", "wwk_sram_sp.sv")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("coverage")
    parser.add_argument("--waivers", default=str(pathlib.Path(__file__).with_name("coverage_waivers.txt")))
    parser.add_argument("--missed", type=int, default=30)
    parser.add_argument("--minimum", type=float, default=90.0, help="percent of lines and of branches")
    args = parser.parse_args()

    points, covers = parse_points(args.coverage)
    points = {point: count for point, count in points.items()
              if point[0].startswith(("wwk_dn_", "wwk_dual_net")) or point[0] in SHARED}
    if not points:
        sys.exit("no line or branch points of the interface in the coverage file")
    waivers = load_waivers(args.waivers)

    totals = {kind: [0, 0] for kind in ("line", "branch")}
    per_file = collections.defaultdict(lambda: {kind: [0, 0] for kind in ("line", "branch")})
    missed = []
    excluded = []
    for point, count in sorted(points.items()):
        if waived(point, waivers):
            excluded.append((point, count))
            continue
        for table in (totals, per_file[point[0]]):
            table[point[3]][1] += 1
            table[point[3]][0] += count > 0
        if count == 0:
            missed.append(point)

    failed = False
    print(f"{'file':28} {'lines':>13} {'branches':>13}")
    for file_name, table in sorted(per_file.items()):
        cells = [f"{hit}/{total}" for hit, total in (table["line"], table["branch"])]
        print(f"{file_name:28} {cells[0]:>13} {cells[1]:>13}")

    # a waiver that matches nothing has gone stale with an edit of the RTL
    print(f"excluded points: {len(excluded)}")
    for (file_name, first, last), reason in zip(waivers, reasons(args.waivers)):
        matched = [(point, count) for point, count in excluded
                   if waived(point, [(file_name, first, last)])]
        where = f"{file_name}:{first}" + (f"-{last}" if last != first else "")
        print(f"  excluded {where}: {len(matched)} points, {reason}")
        if not matched:
            print(f"  waiver {where} matches no coverage point")
            failed = True
        for point, count in matched:
            if count:
                print(f"  note: excluded {point[3]} {point[0]}:{point[1]} {point[4]} was hit {count} times")

    for point in missed[:args.missed]:
        print(f"  missed {point[3]:6} {point[0]}:{point[1]} {point[4]}")
    for kind, (hit, total) in totals.items():
        percent = 100.0 * hit / total if total else 0.0
        verdict = "met" if percent >= args.minimum else "MISSED"
        print(f"{kind} coverage {percent:.1f} % ({hit}/{total}), minimum {args.minimum:.0f} %: {verdict}")
        failed |= percent < args.minimum

    # COVER POINTS
    if not covers:
        print("no cover points in the coverage file")
        failed = True
    for name, count in sorted(covers.items()):
        print(f"cover {name:40} {count:>8}{'' if count else '  MISSED'}")
    unhit = [name for name, count in covers.items() if not count]
    print(f"cover points {len(covers) - len(unhit)}/{len(covers)} hit")
    failed |= bool(unhit)
    sys.exit(1 if failed else 0)


def reasons(path):
    """Reasons of the waivers, in the order load_waivers reads them."""
    found = []
    for line in pathlib.Path(path).read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            found.append(line.partition(" ")[2].strip())
    return found


if __name__ == "__main__":
    main()
