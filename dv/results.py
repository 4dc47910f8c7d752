#!/usr/bin/env python3
import argparse
import fnmatch
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path


def run_results(path):
    """Outcomes of one simulator run: (name, state, detail) tuples."""
    folder = path if path.is_dir() else path.parent
    xml = folder / "results.xml" if path.is_dir() else path
    outcomes = []

    status_file = folder / "exit_status"
    if status_file.exists():
        text = status_file.read_text().strip()
        if text != "0":
            outcomes.append((f"{folder.name} (simulator)", "failed", f"simulator exited with status {text or '?'}"))

    if not xml.exists():
        outcomes.append((folder.name, "failed", f"no results file {xml}"))
        return outcomes
    try:
        root = ElementTree.parse(xml).getroot()
    except ElementTree.ParseError as error:
        outcomes.append((folder.name, "failed", f"cannot parse {xml}: {error}"))
        return outcomes

    cases = root.findall(".//testcase")
    if not cases:
        outcomes.append((folder.name, "failed", f"{xml} holds no test"))
    for case in cases:
        name = f"{case.get('classname', '?')}.{case.get('name', '?')}"
        failure = case.find("failure")
        if failure is None:
            failure = case.find("error")
        if failure is not None:
            detail = failure.get("message") or (failure.text or "").strip().splitlines()[-1:] or ["failed"]
            outcomes.append((name, "failed", detail if isinstance(detail, str) else detail[0]))
        elif case.find("skipped") is not None:
            outcomes.append((name, "skipped", case.find("skipped").get("message", "")))
        else:
            properties = {item.get("name"): item.get("value") for item in case.iter("property")}
            simulated = float(properties.get("sim_time_duration", 0) or 0)
            outcomes.append((name, "passed", f"{simulated / 1000:.1f} us simulated, "
                                             f"{float(case.get('time', 0)):.1f} s"))
    return outcomes


def load_known(path):
    known = {}
    for line in path.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            name, _, reason = line.partition(" ")
            if not reason.strip():
                sys.exit(f"{path}: known failure {name} has no reason")
            known[name] = reason.strip()
    return known


def known_reason(name, known):
    return next((reason for pattern, reason in known.items() if fnmatch.fnmatch(name, pattern)), None)


def main():
    parser = argparse.ArgumentParser(description="Summarise cocotb results files.")
    parser.add_argument("paths", nargs="+", type=Path, help="run folders or results.xml files")
    parser.add_argument("--known", type=Path, help="file of known failing tests, one name and reason a line")
    args = parser.parse_args()
    known = load_known(args.known) if args.known else {}

    outcomes = []
    for path in args.paths:
        if not path.exists():
            outcomes.append((str(path), "failed", "missing"))
            continue
        outcomes.extend(run_results(path))

    # A known failing test is run and reported, but does not fail the suite.
    outcomes = [(name, "known" if state == "failed" and known_reason(name, known) else state, detail)
                for name, state, detail in outcomes]
    for name, state, detail in outcomes:
        print(f"{state.upper():8} {name}  {detail}")
        if state == "known":
            print(f"         known issue: {known_reason(name, known)}")
    known_failed = sum(state == "known" for _, state, _ in outcomes)
    if known_failed:
        print(f"known issues: {known_failed} failing test(s), listed in {args.known}")

    passed = sum(state == "passed" for _, state, _ in outcomes)
    failed = sum(state == "failed" for _, state, _ in outcomes)
    skipped = sum(state == "skipped" for _, state, _ in outcomes)
    summary = f"{passed} passed, {failed} failed"
    if skipped:
        summary += f", {skipped} skipped"
    print(summary)
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
