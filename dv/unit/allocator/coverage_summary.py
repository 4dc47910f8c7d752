import sys
from pathlib import Path


def summary(info, sources):
    wanted = {Path(source).resolve() for source in sources}
    totals = {}
    current = None
    for line in Path(info).read_text().splitlines():
        if line.startswith("SF:"):
            path = Path(line[3:]).resolve()
            current = totals.setdefault(path, [0, 0, 0, 0]) if path in wanted else None
        elif current is None:
            continue
        elif line.startswith("DA:"):
            current[0] += 1
            current[1] += int(line.split(",")[1]) > 0
        elif line.startswith("BRDA:"):
            current[2] += 1
            taken = line.split(",")[3]
            current[3] += taken not in ("-", "0")
    return wanted, totals


def main():
    info, sources = sys.argv[1], sys.argv[2:]
    wanted, totals = summary(info, sources)
    missing = sorted(str(path) for path in wanted if path not in totals)
    print(f"{'file':32} {'lines':>12} {'branches':>12}")
    for path, (lines, hit, branches, taken) in sorted(totals.items()):
        line_pct = 100.0 * hit / lines if lines else 100.0
        branch_pct = 100.0 * taken / branches if branches else 100.0
        print(f"{path.name:32} {hit:5}/{lines:<5} {line_pct:5.1f}%  {taken:5}/{branches:<5} {branch_pct:5.1f}%")
    if missing:
        # A package or a module of continuous assignments has no line or branch points.
        print("no coverage points in: " + ", ".join(Path(path).name for path in missing))
    return 0 if totals else 1


if __name__ == "__main__":
    sys.exit(main())
