#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from collections import namedtuple
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
from results import run_results  # noqa: E402

TABLE = ROOT / "dv/mutants/mutants.tsv"

# BLOCKS
# A unit named <block>_<name> belongs to that block, and a test named <block>:<module> is a module
# of its testbench. Every other unit and test is the router's.
Block = namedtuple("Block", "file_list top makefile target prefix list_variable tests")
BLOCKS = {
    "router": Block("rtl/wwk_router.f", "wwk_router", "dv/dv.mk", "dv-runs", "DV", "RTL_FILE_LIST",
                    "dv/tests"),
    "dn": Block("rtl/wwk_dual_net.f", "wwk_dual_net", "dv/dn/dn.mk", "dn-runs", "DN", "DN_FILE_LIST",
                "dv/dn/tests"),
    "edac": Block("rtl/wwk_edac.f", "wwk_edac", "dv/edac/edac.mk", "edac-runs", "EDAC",
                  "EDAC_FILE_LIST", "dv/edac/tests"),
}

# Unit testbenches by their name in the test column: make file, target and variable prefix
BENCHES = {
    "alloc": ("dv/unit/allocator/allocator.mk", "alloc-test", "ALLOC"),
    "table": ("dv/unit/route_table/route_table.mk", "table-test", "TABLE"),
}
LEFT = ("line gone", "does not build")
MAX_WAIVERS = 2


def block_of(unit):
    prefix, _, name = unit.partition("_")
    return BLOCKS[prefix if name and prefix in BLOCKS else "router"]


def test_module(test):
    prefix, _, module = test.rpartition(":")
    return BLOCKS.get(prefix or "router"), module


def test_exists(test):
    block, module = test_module(test)
    return test in BENCHES or bool(block and (ROOT / block.tests / f"{module}.py").exists())


def read_table(table):
    lines = [line for line in table.read_text().splitlines() if line and not line.startswith("#")]
    columns = lines[0].split("\t")
    rows = []
    for number, line in enumerate(lines[1:], 2):
        fields = line.split("\t")
        if len(fields) != len(columns):
            raise SystemExit(f"run: {table.name} row {number} has {len(fields)} fields, "
                             f"{len(columns)} expected")
        rows.append(dict(zip(columns, fields)))
    return rows


# COMMANDS
def run_command(command, log, timeout):
    """Run one make call in its own process group, so that a time-out ends all of it."""
    with open(log, "w") as output:
        process = subprocess.Popen(command, cwd=ROOT, stdout=output, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGTERM)
            process.wait()
            return None


def bench_sources(name):
    """Design files of a unit testbench, as its make file lists them."""
    makefile, _, prefix = BENCHES[name]
    output = subprocess.run(["make", "-f", makefile, "-pn", f"{name}-clean"], cwd=ROOT,
                            capture_output=True, text=True).stdout
    match = re.search(rf"^{prefix}_RTL := (.+)$", output, re.MULTILINE)
    if not match:
        raise SystemExit(f"run: cannot read {prefix}_RTL from {makefile}")
    return match.group(1).split()


UNREAD = ("no results file", "holds no test", "cannot parse")


def outcomes(folders, build):
    """(name, state, detail) of every test case in the run folders of one test. A bench that
    runs its tests on several tops gets the top in the name, since the cases share names."""
    items = []
    for folder in folders:
        top = folder.relative_to(build / "sim").parent
        prefix = "" if top == Path(".") else f"{top}/"
        items += [(prefix + name, state, detail) for name, state, detail in run_results(folder)]
    return items or [("run", "failed", "no results file: nothing ran")]


def judge(items, baseline, folders):
    """A row is killed only by a test case that passes on the unmutated design."""
    passing = {name for name, state, _ in baseline if state == "passed"}
    kills = [item for item in items if item[1] == "failed" and item[0] in passing
             and not any(text in item[2] for text in UNREAD)]
    if kills:
        kills.sort(key=lambda item: "(simulator)" in item[0])
        detail = f"{kills[0][0]}: {kills[0][2]}"
        if "(simulator)" in kills[0][0]:
            detail += " " + first_error(folders)
        return "killed", detail.splitlines()[0][:150]
    unread = [item for item in items if any(text in item[2] for text in UNREAD)]
    if unread:
        return "undecided", unread[0][2]
    ignored = sum(item[1] == "failed" for item in items)
    return "passed", f"{ignored} failures also seen unmutated" if ignored else ""


def first_error(folders):
    for folder in folders:
        log = folder / "sim.log"
        if log.exists():
            for line in log.read_text(errors="replace").splitlines():
                if "error" in line.lower():
                    return f"({line.strip()[:90]})"
    return ""


def run_test(test, rtl, build, args):
    """One test of a row against the design copy in rtl; rtl is relative to the root."""
    build.mkdir(parents=True, exist_ok=True)
    log = build / "make.log"
    if test in BENCHES:
        makefile, target, prefix = BENCHES[test]
        sources = [source.replace("rtl/", f"{rtl}/", 1) for source in args.sources[test]]
        command = ["make", "--no-print-directory", "-f", makefile, target,
                   f"{prefix}_BUILD={build.relative_to(ROOT)}", f"{prefix}_RTL={' '.join(sources)}",
                   f"{prefix}_JOBS={args.bench_jobs}"]
        status = run_command(command, log, args.timeout)
        folders = sorted(path.parent for path in (build / "sim").glob("**/exit_status"))
    else:
        block, module = test_module(test)
        command = ["make", "--no-print-directory", "-f", block.makefile, block.target,
                   f"{block.prefix}_TESTS={module}", f"{block.prefix}_BUILD={build.relative_to(ROOT)}",
                   f"{block.list_variable}={rtl}/{Path(block.file_list).name}"]
        status = run_command(command, log, args.timeout)
        folders = [build / "sim" / module]
    if status is None:
        return None, folders
    return outcomes(folders, build), folders


# DESIGN COPIES
def take_snapshot(build, revision):
    """Design as the rows see it: the work tree at start, or a committed revision."""
    snapshot = build / "source"
    shutil.rmtree(snapshot, ignore_errors=True)
    snapshot.mkdir(parents=True)
    if revision:
        archive = subprocess.run(["git", "archive", revision, "rtl"], cwd=ROOT, capture_output=True,
                                 check=True).stdout
        subprocess.run(["tar", "-x", "-C", str(snapshot)], input=archive, check=True)
    else:
        shutil.copytree(ROOT / "rtl", snapshot / "rtl")
    return snapshot


def make_copy(row, folder, snapshot):
    """Copy the design and apply the row's change; returns why it cannot, or None."""
    shutil.rmtree(folder, ignore_errors=True)
    shutil.copytree(snapshot / "rtl", folder / "rtl")
    if row is not None:
        path = folder / row["file"]
        lines = path.read_text().splitlines(keepends=True)
        number = int(row["line"])
        if number > len(lines) or lines[number - 1].strip() != row["old"]:
            found = [str(index) for index, line in enumerate(lines, 1) if line.strip() == row["old"]]
            moved = f", the text is now on line {' and '.join(found)}" if found else ""
            return f"{row['file']}:{number} no longer reads as in the table{moved}"
        indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
        lines[number - 1] = indent + row["new"] + "\n"
        path.write_text("".join(lines))

    # File lists with absolute paths into the copy
    for file_list in {block.file_list for block in BLOCKS.values()}:
        entries = [line.split("#")[0].strip() for line in (folder / file_list).read_text().splitlines()]
        (folder / file_list).write_text("".join(
            f"{entry}\n" if entry.startswith(("-", "+", "/")) else f"{folder / entry}\n"
            for entry in entries if entry))
    return None


def builds(folder, row):
    block = block_of(row["unit"])
    result = subprocess.run(["slang", "--top", block.top, "-q", "-f", str(folder / block.file_list)],
                            capture_output=True, text=True)
    (folder / "build.log").write_text(result.stdout + result.stderr)
    return result.returncode == 0


def prove(row, folder, args):
    """Equivalence proof of an unobservable mutant, original against the copy. The script in
    equiv/ beside the table names the two design folders @GOLD@ and @GATE@."""
    template = args.table.parent / "equiv" / f"{row['id']}.eqy"
    if not template.exists():
        return "undecided", f"no proof script {template}"
    script = folder / template.name
    script.write_text(template.read_text().replace("@GOLD@", str(args.snapshot / "rtl"))
                      .replace("@GATE@", str(folder / "rtl")))
    work = folder / "eqy"
    shutil.rmtree(work, ignore_errors=True)
    status = run_command(["eqy", "-d", str(work), str(script)], folder / "eqy.log", args.timeout)
    if status is None:
        return "undecided", f"proof timed out after {args.timeout} s"
    if status != 0:
        return "undecided", f"proof failed with status {status}, see {folder / 'eqy.log'}"
    return "equivalent", f"proved by {template.name}"


def run_row(row, args):
    folder = args.build / row["id"]
    marked = row["status"].split(":")[0].strip()
    if marked in LEFT:
        return "left", f"marked {marked} in the table"
    error = make_copy(row, folder, args.snapshot)
    if error:
        return "line gone", error
    if not builds(folder, row):
        return "does not build", f"see {(folder / 'build.log').relative_to(ROOT)}"
    if marked == "equivalent":
        return prove(row, folder, args)

    rtl = str(folder.relative_to(ROOT) / "rtl")
    notes = []
    for test in args.tests or row["test"].split():
        items, folders = run_test(test, rtl, folder / test.replace(":", "-"), args)
        if items is None:
            return "undecided", f"{test}: wall-clock time-out after {args.timeout} s"
        baseline = args.baseline[test].result()[0] or []
        state, detail = judge(items, baseline, folders)
        if state != "passed":
            return state, f"{test}: {detail}"
        if detail:
            notes.append(f"{test}: {detail}")
    return "survived", "; ".join(notes) or "every listed test passed"


def run_baseline(test, args):
    folder = args.build / "baseline"
    return run_test(test, str(folder.relative_to(ROOT) / "rtl"), folder / test.replace(":", "-"), args)


# SUMMARY
def main():
    parser = argparse.ArgumentParser(description="Run the mutant table against its tests.")
    parser.add_argument("--units", nargs="*", help="units whose rows run (default: all)")
    parser.add_argument("--ids", nargs="*", help="rows to run (default: all)")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--bench-jobs", type=int, default=2, help="parallel runs in a unit testbench")
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds per make call")
    parser.add_argument("--build", type=Path, default=ROOT / "build/mutants")
    parser.add_argument("--revision", help="take rtl/ from this commit instead of the work tree")
    parser.add_argument("--tests", nargs="*", help="run these tests instead of each row's own")
    parser.add_argument("--table", type=Path, default=TABLE)
    args = parser.parse_args()
    args.build = args.build.resolve()
    args.snapshot = take_snapshot(args.build, args.revision)
    make_copy(None, args.build / "baseline", args.snapshot)

    args.table = args.table.resolve()
    rows = [row for row in read_table(args.table)
            if (not args.units or row["unit"] in args.units) and (not args.ids or row["id"] in args.ids)]
    if not rows:
        raise SystemExit("run: no row selected")
    waivers = [row for row in read_table(args.table) if row["status"].startswith("waived")]
    problems = []
    if len(waivers) > MAX_WAIVERS:
        problems.append(f"{len(waivers)} rows waived, at most {MAX_WAIVERS} allowed")
    problems += [f"{row['id']} is waived without a reason" for row in waivers
                 if not row["status"].partition(":")[2].strip()]
    problems += [f"{row['id']} lists {test}, which has no test module" for row in rows
                 for test in row["test"].split() if not test_exists(test)]

    # A test that fails on the design itself kills nothing, so every test also runs unmutated.
    tests = sorted(set(args.tests or []) | {test for row in rows if row["status"] != "equivalent"
                                            for test in row["test"].split()})
    args.sources = {test: bench_sources(test) for test in tests if test in BENCHES}
    start = time.time()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # Baselines go first, so a row that waits for one never holds up its start.
        args.baseline = {test: pool.submit(run_baseline, test, args) for test in tests}
        futures = {row["id"]: pool.submit(run_row, row, args) for row in rows}
        results = {key: future.result() for key, future in futures.items()}
        baseline = {test: future.result() for test, future in args.baseline.items()}
    notes = []
    for test, (items, _) in baseline.items():
        failures = [item for item in items or [(test, "failed", "wall-clock time-out")]
                    if item[1] == "failed"]
        for name, _, detail in failures:
            notes.append(f"NOTE unmutated design fails {name}, which then decides no row: "
                         f"{detail.splitlines()[0][:90]}")

    # Table
    print(f"{'id':4} {'unit':9} {'kind':8} {'operator':16} {'test':40} result")
    passed = failed = skipped = 0
    for row in rows:
        state, detail = results[row["id"]]
        waived = row["status"].startswith("waived")
        if state == "left":
            skipped += 1
        elif state in ("killed", "equivalent") or (state == "survived" and waived):
            passed += 1
        else:
            failed += 1
        label = f"{state}, waived" if waived and state == "survived" else state
        print(f"{row['id']:4} {row['unit']:9} {row['kind']:8} {row['operator']:16} "
              f"{row['test']:40} {label}  {detail}")
    for note in notes:
        print(note)
    for problem in problems:
        print(f"ERROR {problem}")
    print(f"mutant runs took {time.time() - start:.0f} s")
    summary = f"{passed} passed, {failed + len(problems)} failed"
    print(summary + (f", {skipped} skipped" if skipped else ""))
    return 1 if failed or problems else 0


if __name__ == "__main__":
    sys.exit(main())
