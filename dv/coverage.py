"""Line and branch coverage and cover points of the RTL from a merged Verilator coverage file."""

import argparse
import collections
import fnmatch
import pathlib
import sys


def parse_points(path):
    points = collections.Counter()
    covers = collections.Counter()
    for line in pathlib.Path(path).read_text().splitlines():
        if not line.startswith("C '"):
            continue
        key, _, count = line[3:].rpartition("' ")
        fields = dict(part.split("\x02", 1) for part in key.split("\x01") if "\x02" in part)
        kind = fields.get("t")
        source = pathlib.Path(fields["f"])
        if kind == "user":
            covers[fields.get("o", "")] += int(count)
            continue
        if kind not in ("line", "branch") or source.parent.name != "rtl":
            continue
        point = (source.name, int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""))
        points[point] += int(count)
    return points, covers


def load_waivers(path):
    waivers = []
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        where, _, reason = line.partition(" ")
        file_name, _, lines = where.partition(":")
        first, _, last = lines.partition("-")
        if not reason.strip() or not first.isdigit():
            sys.exit(f"{path}:{number}: expected FILE:LINE[-LINE] REASON")
        waivers.append((file_name, int(first), int(last or first), reason.strip()))
    return waivers


def waived(point, waiver):
    pattern, first, last, _ = waiver
    return fnmatch.fnmatch(point[0], pattern) and first <= point[1] <= last


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("coverage")
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--files", nargs="+", default=["*"], help="RTL file names counted, as patterns")
    parser.add_argument("--minimum", type=float, default=90.0, help="percent of lines and of branches")
    parser.add_argument("--missed", type=int, default=40)
    args = parser.parse_args()

    points, covers = parse_points(args.coverage)
    points = {point: count for point, count in points.items()
              if any(fnmatch.fnmatch(point[0], pattern) for pattern in args.files)}
    if not points:
        sys.exit(f"no RTL line or branch points of {' '.join(args.files)} in the coverage file")
    waivers = load_waivers(args.waivers)

    totals = {kind: [0, 0] for kind in ("line", "branch")}
    per_file = collections.defaultdict(lambda: {kind: [0, 0] for kind in ("line", "branch")})
    missed = []
    excluded = collections.defaultdict(list)
    for point, count in sorted(points.items()):
        matching = [waiver for waiver in waivers if waived(point, waiver)]
        if matching:
            excluded[matching[0]].append((point, count))
            continue
        kind = point[3]
        for table in (totals, per_file[point[0]]):
            table[kind][1] += 1
            table[kind][0] += count > 0
        if count == 0:
            missed.append(point)

    failed = False
    print(f"{'file':28} {'lines':>13} {'branches':>13}")
    for file_name, table in sorted(per_file.items()):
        cells = [f"{hit}/{total}" for hit, total in (table["line"], table["branch"])]
        print(f"{file_name:28} {cells[0]:>13} {cells[1]:>13}")

    # EXCLUSIONS
    # A waiver that matches no point has gone stale with an edit of the RTL.
    print(f"excluded points: {sum(len(matched) for matched in excluded.values())}")
    for waiver in waivers:
        file_name, first, last, reason = waiver
        where = f"{file_name}:{first}" + (f"-{last}" if last != first else "")
        print(f"  excluded {where}: {len(excluded[waiver])} points, {reason}")
        if not excluded[waiver]:
            print(f"  waiver {where} matches no coverage point")
            failed = True
        for point, count in excluded[waiver]:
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


if __name__ == "__main__":
    main()
