#!/usr/bin/env python3
import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
from collections import Counter
from pathlib import Path

from run import block_of, test_exists

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
SEED = "wewak-mutants"
COLUMNS = ["id", "file", "line", "unit", "kind", "operator", "old", "new", "test", "status"]
LEFT = ("line gone", "does not build")
HEADER = ("# Deliberate test bugs. Each row is applied to a copy of rtl/ by run.py and never to "
          "the design itself.")

# UNITS AND THEIR TESTS
UNITS = [
    (r"wwk_input_port", "input", "test_path test_corners test_timeout"),
    (r"wwk_(route_table|sram_sp)", "table", "table test_logical"),
    (r"wwk_(alloc_\w+|allocator|find_first)", "allocator", "alloc test_stress"),
    (r"wwk_(crossbar|output_port)", "crossbar", "test_path test_corners"),
    (r"wwk_config_\w+", "config", "test_registers test_commands"),
    (r"wwk_timecode", "timecode", "test_timecode"),
    (r"wwk_(fault_manager|tmr_reg|parity_reg)", "fault",
     "test_upset test_registers test_timeout test_corners"),
    (r"wwk_apb_slave", "apb", "test_registers test_apb"),
    (r"wwk_dn_(tx|link_out)", "dn_tx", "dn:test_tx dn:test_smoke dn:test_random dn:test_upset"),
    (r"wwk_dn_rx\w*", "dn_rx", "dn:test_rx dn:test_smoke dn:test_random"),
    (r"wwk_dn_filter", "dn_filter", "dn:test_rx dn:test_aging dn:test_random"),
    (r"wwk_dn_merge", "dn_merge", "dn:test_rx dn:test_smoke dn:test_perf"),
    (r"wwk_(dn_regs|reg_\w+)", "dn_regs", "dn:test_regs dn:test_tx dn:test_rx dn:test_upset"),
    (r"wwk_edac_issue", "edac_issue", "edac:test_random edac:test_perf edac:test_held edac:test_upsets"),
    (r"wwk_edac_decode", "edac_decode", "edac:test_random edac:test_errors edac:test_inject"),
    (r"wwk_edac_scrub", "edac_scrub", "edac:test_scrub edac:test_init edac:test_reset edac:test_upsets"),
    (r"wwk_edac_rsp", "edac_rsp", "edac:test_random edac:test_perf edac:test_held"),
    (r"wwk_edac_regs", "edac_regs",
     "edac:test_regs edac:test_errors edac:test_inject edac:test_reset edac:test_upsets"),
]
# The RAM wrapper holds the macro hookup, which is not simulated, and a model of the macro.
EXCLUDED = {"wwk_router.sv", "wwk_dual_net.sv", "wwk_edac.sv", "wwk_sram_sp.sv"}

# Branches that the tested build does not elaborate
INACTIVE_BRANCHES = {"gen_plain", "gen_no_wait"}

# LINE FILTERS
DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|int|integer|byte|localparam|parameter|typedef|genvar|import|input|"
    r"output|inout|function|endfunction|task|endtask|module|endmodule|property|endproperty)\b"
    r"|^\w+(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*\s*(,\s*\w+)*\s*;$")
STRUCTURE = re.compile(r"^(\.|\)|wwk_\w+\s*#|end\b|begin\b|else\s*begin|case\b|endcase|default\s*:"
                       r"|always_\w+|always\b|initial\b|for\s*\(|assert\b|assume\b|cover\b)")
GENERATE_OR_RESET = re.compile(r"^(end\s+else\s+)?if\s*\((.*begin\s*:\s*gen_|!rst_ni\))")
CASE_LABEL = re.compile(r"^\w+(\[[^\]]*\])?\s*:\s+(?=[\w.\[\]]+\s*=)")

CONTROL_NAME = re.compile(
    r"state|valid|ready|grant|gnt|own|closing|close|release|arm\b|load|withdraw|retry|abandon|"
    r"expire|active|progress|pop|push|store|full|empty|busy|accept|refused|hit|forward|send|"
    r"_go\b|pending|urgent|start|enable|eligible|chosen|found|select_valid|needs_table|drop|spill|link|timeout|"
    r"irq|clear|stay|arrive|removed|granted|ahead|room|write\b|_we\b|_ce\b|receiving|ok\b|"
    r"strip|discard|listed|append|candidates|available|free|dropping|end_marker|lost|sel\b|"
    r"ack|err\b|done|err_o|clearing|in_sequence|hazard|take\b|want|starving|issue\b|"
    r"\b(ce|we|host|wb|scrub)\b|skip|waited|waiting|_here\b|offered\b|written_over|single|double|"
    r"fail|_read\b|_partial\b|host_range|init_|sweep|running|due\b|request\b|idle(_o)?\b|mapped|"
    r"is_counter|disagree|logged|setup")

# OPERATORS
SIMPLE_TERM = r"[!~]?[\w.']+(\[[^\]]*\])*"
TERM_END = r"(?=\s*(\)|;|,|&&|\|\||\?|$))"
NONBLOCKING = re.compile(r"^[\w.\[\]]+\s*<=")


def balanced_if(text):
    match = re.match(r"^((?:end\s+else\s+)?if\s*)\((.*)\)(\s*begin)?$", text)
    if not match:
        return None
    depth = 0
    for character in match.group(2):
        depth += {"(": 1, ")": -1}.get(character, 0)
        if depth < 0:
            return None
    if depth:
        return None
    return f"{match.group(1)}(!({match.group(2)})){match.group(3) or ''}"


def swap_arms(text):
    depth = 0
    question = colon = None
    for index, character in enumerate(text):
        if character in "([{":
            depth += 1
        elif character in ")]}":
            depth -= 1
        elif character == "?" and question is None:
            question = (index, depth)
        elif character == ":" and question and colon is None and depth == question[1]:
            colon = index
    if question is None or colon is None or text.count("?") != 1:
        return None
    tail = re.search(r"[;,]\s*$", text[colon:]) or re.search(r"\)\s*[;,]\s*$", text[colon:])
    end = colon + (tail.start() if tail else len(text) - colon)
    first, second = text[question[0] + 1:colon].strip(), text[colon + 1:end].strip()
    if first.count("(") != first.count(")") or second.count("(") != second.count(")"):
        return None
    return f"{text[:question[0] + 1]} {second} : {first}{text[end:]}"


def stuck(value):
    def apply(text):
        match = re.match(r"^(assign\s+)?([\w.\[\]+\-:]+\s*(=|<=|\|=)\s*)(.+);$", text)
        if not match or match.group(4).strip() in ("'0", "'1", "1'b0", "1'b1"):
            return None
        return f"{match.group(1) or ''}{match.group(2)}{value};"
    return apply


def relational_le(text):
    if NONBLOCKING.match(text) or "<=" not in text:
        return None
    return text.replace("<=", "<", 1)


def first(pattern, replacement):
    def apply(text):
        new = re.sub(pattern, replacement, text, count=1)
        return new if new != text else None
    return apply


def off_by_one(text):
    # Part-select bounds and cast widths are left alone.
    ranges = [match.span() for match in re.finditer(r"\[[^\[\]]*:[^\[\]]*\]", text)]
    for match in re.finditer(r"(?<![\w'.$])(\d+)(?![\w'.]|\)')", text):
        if not any(start < match.start() < end for start, end in ranges):
            return text[:match.start()] + str(int(match.group(1)) + 1) + text[match.end():]
    return None


OPERATORS = {
    "eq_to_ne": first(r"(?<![=!<>])==(?!=)", "!="),
    "ne_to_eq": first(r"!=(?!=)", "=="),
    "land_to_lor": first(r"&&", "||"),
    "lor_to_land": first(r"\|\|", "&&"),
    "and_to_or": first(r"(?<=[\w)\]]) & (?=[\w(~!{])", " | "),
    "or_to_and": first(r"(?<=[\w)\]]) \| (?=[\w(~!{])", " & "),
    "xor_to_or": first(r" \^ ", " | "),
    "plus_to_minus": first(r"(?<=[\w)\]]) \+ (?=[\w(])", " - "),
    "minus_to_plus": first(r"(?<=[\w)\]]) - (?=[\w(])", " + "),
    "ge_to_gt": first(r">=", ">"),
    "gt_to_ge": first(r"(?<=[\w)\]]) > (?=[\w(])", " >= "),
    "le_to_lt": relational_le,
    "lt_to_le": first(r"(?<=[\w)\]]) < (?=[\w(])", " <= "),
    "invert_condition": balanced_if,
    "drop_not": first(r"[!~](?=[\w(])", ""),
    "swap_arms": swap_arms,
    "const_off_by_one": off_by_one,
    "flip_bit_const": lambda text: first(r"1'b1", "1'b0")(text) or first(r"1'b0", "1'b1")(text),
    "stuck_at_0": stuck("'0"),
    "stuck_at_1": stuck("'1"),
    "drop_and_term": first(r"\s*&&\s*" + SIMPLE_TERM + TERM_END, ""),
    "drop_or_term": first(r"\s*\|\|\s*" + SIMPLE_TERM + TERM_END, ""),
}


# CANDIDATE LINES
def unit_of(name):
    for pattern, unit, tests in UNITS:
        if re.fullmatch(pattern + r"\.sv", name):
            return unit, tests
    raise SystemExit(f"draw: no unit for {name}")


def candidates(path):
    lines = path.read_text().splitlines()
    in_header = in_block_comment = in_declaration = False
    skip_depth = 0
    inactive_depth = 0
    condition_stack = []
    statement_target = ""
    found = []

    for number, raw in enumerate(lines, 1):
        text = raw.strip()

        # comments and preprocessor
        if in_block_comment:
            in_block_comment = "*/" not in text
            continue
        if text.startswith("/*"):
            in_block_comment = "*/" not in text
            continue
        full = text
        text = re.sub(r"//.*", "", text).strip()
        # Both branches on SYNTHESIS are skipped: assertions, and logic that is not simulated.
        if text.startswith("`if"):
            synthesis = bool(re.match(r"`if(n?)def\s+SYNTHESIS\b", text))
            condition_stack.append(synthesis)
            skip_depth += synthesis
            continue
        if text.startswith("`endif") and condition_stack:
            skip_depth -= condition_stack.pop()
            continue
        if skip_depth or not text or text.startswith("`"):
            continue

        # branches of other builds
        if inactive_depth:
            inactive_depth += text.count("begin") - len(re.findall(r"\bend\b", text))
            continue
        label = re.search(r"begin\s*:\s*(\w+)", text)
        if label and label.group(1) in INACTIVE_BRANCHES:
            inactive_depth = 1
            continue

        # port lists and declarations
        if text.startswith("module"):
            in_header = True
        if in_header:
            in_header = not re.match(r"^\)\s*;", text)
            continue
        if in_declaration:
            in_declaration = not text.endswith(";")
            continue
        if DECLARATION.match(text):
            in_declaration = not text.endswith(";") and not text.startswith(("function", "task"))
            continue
        if "$" in text:
            continue

        # statement target, kept across continuation lines
        if GENERATE_OR_RESET.match(text):
            continue
        body = CASE_LABEL.sub("", text)
        target = re.match(r"^(?:assign\s+)?([\w.]+)(?:\[[^\]]*\])*\s*(?:=|<=|\|=|&=|\+=)", body)
        if target:
            statement_target = target.group(1)
        condition = bool(re.match(r"^(end\s+else\s+)?if\s*\(", text))
        if STRUCTURE.match(text) and not condition:
            continue

        operators = [name for name, apply in OPERATORS.items() if apply(text) not in (None, text)]
        if not operators:
            continue
        control = condition or bool(CONTROL_NAME.search(statement_target if not condition else ""))
        if not control and not target and CONTROL_NAME.search(text):
            control = True
        found.append({"file": str(path.relative_to(ROOT)), "line": number, "old": full,
                      "code": text, "raw": raw, "kind": "control" if control else "datapath",
                      "operators": operators})
        if text.endswith(";"):
            statement_target = ""
    return found


# DRAWING
# shuf reads its random source from the start, so a source that repeats the seed gives every
# seed with a shared prefix the same order. The source is a hash chain of the seed instead.
def random_source(seed, folder):
    path = Path(folder) / "source"
    block = hashlib.sha256(seed.encode()).digest()
    with path.open("wb") as source:
        for _ in range(4096):
            source.write(block)
            block = hashlib.sha256(block).digest()
    return path


def shuffled(items, seed):
    keys = "\n".join(str(index) for index in range(len(items)))
    with tempfile.TemporaryDirectory() as folder:
        result = subprocess.run(["shuf", f"--random-source={random_source(seed, folder)}"],
                                input=keys + "\n", capture_output=True, text=True, check=True)
    return [items[int(index)] for index in result.stdout.split()]


def builds(candidate, new):
    block = block_of(candidate["unit"])
    entries = [line.split("#")[0].strip() for line in (ROOT / block.file_list).read_text().splitlines()]
    design = [ROOT / entry for entry in entries if entry]
    with tempfile.TemporaryDirectory() as folder:
        mutated = Path(folder) / Path(candidate["file"]).name
        lines = (ROOT / candidate["file"]).read_text().splitlines(keepends=True)
        indent = candidate["raw"][:len(candidate["raw"]) - len(candidate["raw"].lstrip())]
        lines[candidate["line"] - 1] = indent + new + "\n"
        mutated.write_text("".join(lines))
        files = [str(mutated) if path.name == mutated.name else str(path) for path in design]
        result = subprocess.run(["slang", "--top", block.top, "-q", *files],
                                capture_output=True, text=True)
    return result.returncode == 0


def pick_fault(candidate, used):
    # The operator used least so far in the table goes first, and the shuffle of the line breaks
    # ties. Without this, assignments would mostly get stuck_at_0 or stuck_at_1, which apply to
    # nearly every line.
    order = shuffled(candidate["operators"], f"{SEED}:{candidate['file']}:{candidate['line']}")
    for name in sorted(order, key=lambda name: used[name]):
        new = OPERATORS[name](candidate["code"]) + candidate["old"][len(candidate["code"]):]
        if builds(candidate, new):
            return name, new
    return None


def draw(pool, count, used):
    # Round robin over the units in their order of appearance, so that every unit gets a share.
    by_unit = {}
    for candidate in shuffled(pool, f"{SEED}:{pool[0]['kind']}" if pool else SEED):
        by_unit.setdefault(candidate["unit"], []).append(candidate)
    drawn = []
    while len(drawn) < count and any(by_unit.values()):
        for unit in list(by_unit):
            while by_unit[unit] and len(drawn) < count:
                candidate = by_unit[unit].pop(0)
                fault = pick_fault(candidate, used)
                if fault:
                    used[fault[0]] += 1
                    drawn.append((candidate, *fault))
                    break
    return drawn


def read_table(table):
    if not table.exists():
        return []
    rows = [line.split("\t") for line in table.read_text().splitlines()
            if line and not line.startswith("#")]
    if rows and rows[0] == COLUMNS:
        rows = rows[1:]
    return [dict(zip(COLUMNS, row)) for row in rows]


def main():
    units = [unit for _, unit, _ in UNITS]
    parser = argparse.ArgumentParser(description="Draw one-line RTL mutants into the table.")
    parser.add_argument("--control", type=int, default=15, help="control rows wanted in all")
    parser.add_argument("--datapath", type=int, default=15, help="datapath rows wanted in all")
    parser.add_argument("--count", type=int,
                        help="rows wanted in all for the chosen units, half of them control")
    parser.add_argument("--units", nargs="+", choices=units, default=units,
                        help="units to draw for, and whose rows are counted")
    parser.add_argument("--dry-run", action="store_true",
                        help="print the rows and the operator spread, leave the table alone")
    parser.add_argument("--list", action="store_true", help="print the candidate lines only")
    parser.add_argument("--table", type=Path, default=TABLE, help="table to read and extend")
    args = parser.parse_args()
    if args.count is not None:
        args.control = (args.count + 1) // 2
        args.datapath = args.count // 2

    pool = []
    reported = set()
    for path in sorted((ROOT / "rtl").glob("wwk_*.sv")):
        if path.name in EXCLUDED or path.name.endswith("_pkg.sv"):
            continue
        unit, tests = unit_of(path.name)
        if unit not in args.units:
            continue

        # A row lists only tests that exist when it is drawn, and the draw says which it left out.
        missing = [test for test in tests.split() if not test_exists(test)]
        tests = " ".join(test for test in tests.split() if test not in missing)
        if not tests:
            raise SystemExit(f"draw: none of the tests of {unit} exists")
        if missing and unit not in reported:
            print(f"draw: {unit} rows leave out {' '.join(missing)}, which do not exist yet")
            reported.add(unit)
        for candidate in candidates(path):
            pool.append({**candidate, "unit": unit, "test": tests})
    if args.list:
        for item in pool:
            print(f"{item['kind']:8} {item['unit']:9} {item['file']}:{item['line']}  {item['old']}"
                  f"  [{' '.join(item['operators'])}]")
        print(f"{len(pool)} candidate lines")
        return 0

    # Later draws only add rows, and never take a line the table already holds. Rows marked as
    # gone or not building are not counted, so a refresh draws their replacements.
    rows = read_table(args.table)
    taken = {(row["file"], row["old"]) for row in rows}
    counted = [row for row in rows if row["unit"] in args.units and row["status"] not in LEFT]
    used = Counter(row["operator"] for row in rows)
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    added = []
    for kind, wanted in (("control", args.control), ("datapath", args.datapath)):
        missing = wanted - sum(row["kind"] == kind for row in counted)
        pool_kind = [item for item in pool
                     if item["kind"] == kind and (item["file"], item["old"]) not in taken]
        for candidate, operator, new in draw(pool_kind, max(missing, 0), used):
            added.append({"id": f"M{next_id:02d}", "file": candidate["file"],
                          "line": str(candidate["line"]), "unit": candidate["unit"], "kind": kind,
                          "operator": operator, "old": candidate["old"], "new": new,
                          "test": candidate["test"], "status": "drawn"})
            next_id += 1

    for row in added:
        print(f"{row['id']}  {row['kind']:8} {row['unit']:9} {row['file']}:{row['line']}  "
              f"{row['operator']}")
    if args.dry_run:
        spread = Counter(row["operator"] for row in added)
        print(f"draw: {len(added)} rows would be added, by operator:")
        for name in OPERATORS:
            print(f"  {name:17} {spread[name]:4}")
        return 0
    if not added:
        print("draw: the table already holds the rows asked for")
        return 0
    with args.table.open("a") as table:
        if not rows:
            table.write(HEADER + "\n" + "\t".join(COLUMNS) + "\n")
        for row in added:
            table.write("\t".join(row[column] for column in COLUMNS) + "\n")
    print(f"draw: {len(added)} rows added to {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
