#!/usr/bin/env python3
# RTL mutant draw and run

import argparse
import csv
import os
import random
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPOSITORY = Path(__file__).resolve().parents[1]
TABLE = REPOSITORY / "dv" / "mutants" / "mutants.csv"
PRUNED = REPOSITORY / "dv" / "mutants" / "pruned.csv"
WORK = REPOSITORY / "build" / "mutants"
UNITS = ["regs", "queue", "walker", "fetch", "decoder", "qo", "score", "softmax", "value", "finalize", "append"]
TOTAL = 30
SEED = 20261220
WAIVER_LIMIT = 2
COLUMNS = ["id", "file", "line", "unit", "class", "operator", "old", "new", "test", "status", "waiver"]
HEADER = [
    "# Deliberate one-line faults for testing the tests. scripts/mutants.py applies each one",
    "# to a copy of rtl/ under build/mutants/ and never to rtl/ itself.",
]
REMOVABLE = ("line gone", "build error")

# A survivor whose waiver column starts with this is a listed known issue: it is reported
# on every run but does not fail it, and it is not one of the waived equivalent mutants
KNOWN_ISSUE = "known issue:"


# Never draw lines that declare rather than compute
DECLARATION = re.compile(
    r"^\s*(module|endmodule|interface|endinterface|package|endpackage|import|input|output|inout|"
    r"logic|wire|reg|bit|byte|int|integer|longint|shortint|genvar|parameter|localparam|typedef|"
    r"function|endfunction|task|endtask|modport|`|end\b|begin\b|endcase|endgenerate|generate|else\s*$|"
    r"\}|\);)"
)

# A line is control when it assigns a signal whose name contains one of these words, or
# sits in an always block that has a case on a signal named like a state
CONTROL_NAME = re.compile(r"valid|ready|state|count|grant|credit|done", re.IGNORECASE)
STATE_CASE = re.compile(r"\bcase\s*\(\s*[\w.]*state", re.IGNORECASE)

# Match an assignment after an optional case label
LABEL = r"(?:[A-Za-z_]\w*(?:::[A-Za-z_]\w*)*|\d+'[sS]?[bodhBODH][\w]+|\d+|default)\s*:(?!:)\s*"
TARGET = r"[A-Za-z_]\w*(?:\[[^\]]*\])*(?:\.[A-Za-z_]\w*(?:\[[^\]]*\])*)*"
ASSIGNMENT = re.compile(rf"^(\s*(?:{LABEL})?(?:assign\s+)?)({TARGET})\s*(<=|=)(?!=)\s*")
CONDITION = re.compile(rf"^(\s*(?:{LABEL})?(?:end\s+)?(?:else\s+)?if\s*)\(")


def log(message):
    print(f"mutants: {message}", flush=True)


# Read and write the table


def read_table():
    if not TABLE.is_file():
        return None
    lines = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
    rows = list(csv.DictReader(lines))
    for row in rows:
        for column in COLUMNS:
            row.setdefault(column, "")
            row[column] = row[column] or ""
    return rows


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as handle:
        handle.write("\n".join(HEADER) + "\n")
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow({column: row.get(column, "") for column in COLUMNS})


# Mutate one line


def code_part(text):
    return text.split("//", 1)[0]


def matching_paren(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return None


def expression_span(code):
    """Part of a line that is expression: an if condition, or the right side of an assignment."""
    condition = CONDITION.match(code)
    if condition:
        start = condition.end() - 1
        end = matching_paren(code, start)
        return (start, end) if end is not None else None
    assignment = ASSIGNMENT.match(code)
    if assignment:
        return (assignment.end(), len(code))
    if "<=" in code:
        return None
    return (0, len(code))


def swap_equality(code):
    match = re.search(r"(?<![=!<>])(==|!=)(?!=)", code)
    if not match:
        return None
    other = "!=" if match.group(1) == "==" else "=="
    return code[: match.start()] + other + code[match.end() :]


def swap_relational(code):
    span = expression_span(code)
    if span is None:
        return None
    start, end = span
    region = code[start:end]
    match = re.search(r"(?<![<>=!\-|])(<=|>=|<|>)(?![<>=\->])", region)
    if not match:
        return None
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group(1)]
    position = start + match.start()
    return code[:position] + swap + code[position + len(match.group(1)) :]


def swap_logical(code):
    match = re.search(r"&&|\|\|", code)
    if not match:
        return None
    other = "||" if match.group(0) == "&&" else "&&"
    return code[: match.start()] + other + code[match.end() :]


def swap_increment(code):
    match = re.search(r"([+-])(\s*)(1'b1|1'd1|1)(?![\w'])", code)
    if not match or re.search(r"[+-]\s*$", code[: match.start()]):
        return None
    sign = "-" if match.group(1) == "+" else "+"
    return code[: match.start()] + sign + match.group(2) + match.group(3) + code[match.end() :]


def invert_condition(code):
    condition = CONDITION.match(code)
    if not condition:
        return None
    start = condition.end() - 1
    end = matching_paren(code, start)
    if end is None:
        return None
    return code[: start + 1] + "!(" + code[start + 1 : end] + "))" + code[end + 1 :]


def swap_constant(code):
    match = re.search(r"1'b[01]", code)
    if not match:
        return None
    other = "1'b0" if match.group(0) == "1'b1" else "1'b1"
    return code[: match.start()] + other + code[match.end() :]


def operand_end(code, start):
    """End of the operand that starts at start: a parenthesized group or a name with selects."""
    index = start
    while index < len(code) and code[index] in " ~!":
        index += 1
    if index < len(code) and code[index] in "({":
        closing = {"(": ")", "{": "}"}[code[index]]
        depth = 0
        for position in range(index, len(code)):
            if code[position] == code[index]:
                depth += 1
            elif code[position] == closing:
                depth -= 1
                if depth == 0:
                    return position + 1
        return None
    match = re.match(r"[\w.'$]+", code[index:])
    if not match:
        return None
    index += match.end()
    while index < len(code) and code[index] == "[":
        closing = code.find("]", index)
        if closing < 0:
            return None
        index = closing + 1
    return index


def drop_term(code):
    span = expression_span(code)
    if span is None:
        return None
    start, end = span
    for match in re.finditer(r"(?<![&|])\s*([&|])(?![&|=])", code[start:end]):
        before = code[: start + match.start()].rstrip()
        if not before or before[-1] in "(=?:,{&|!~":
            continue
        operand_start = start + match.end()
        operand_stop = operand_end(code, operand_start)
        if operand_stop is None:
            continue
        return code[: start + match.start()] + code[operand_stop:]
    return None


def shift_index(code):
    span = expression_span(code)
    if span is None:
        return None
    start, end = span
    for match in re.finditer(r"(?<=[\w\]])\[([^\[\]:]+)\]", code[start:end]):
        text = match.group(1).strip()
        if not text or "+" in text or "-" in text:
            continue
        return code[: start + match.start()] + f"[{text} + 1]" + code[start + match.end() :]
    return None


OPERATORS = [
    ("swap ==/!=", swap_equality),
    ("swap </<=", swap_relational),
    ("swap &&/||", swap_logical),
    ("swap +1/-1", swap_increment),
    ("invert condition", invert_condition),
    ("swap 1'b1/1'b0", swap_constant),
    ("drop &/| term", drop_term),
    ("index off by one", shift_index),
]


def mutate(text, chooser):
    """Apply one of the operators that change the line, picked by chooser."""
    code = code_part(text)
    comment = text[len(code) :]
    applicable = []
    for name, operator in OPERATORS:
        changed = operator(code)
        if changed is not None and changed != code:
            applicable.append((name, changed + comment))
    if not applicable:
        return None
    return applicable[chooser.randrange(len(applicable))]


# Draw lines


def always_blocks(lines):
    """Line ranges of always blocks, each with a flag for a case on a state signal."""
    blocks = []
    index = 0
    while index < len(lines):
        if re.match(r"^\s*always", code_part(lines[index])):
            depth = 0
            seen = False
            fsm = False
            end = index
            for position in range(index, len(lines)):
                code = code_part(lines[position])
                fsm = fsm or bool(STATE_CASE.search(code))
                depth += len(re.findall(r"\bbegin\b|\bcase\b|\bcasez\b|\bunique\s+case\b", code))
                depth -= len(re.findall(r"\bend\b|\bendcase\b", code))
                seen = seen or "begin" in code
                end = position
                if seen and depth <= 0:
                    break
                if not seen and code.rstrip().endswith(";"):
                    break
            blocks.append((index, end, fsm))
            index = end + 1
        else:
            index += 1
    return blocks


def classify(lines, number, blocks):
    match = ASSIGNMENT.match(code_part(lines[number]))
    if match and CONTROL_NAME.search(match.group(2)):
        return "control"
    for start, end, fsm in blocks:
        if start <= number <= end and fsm:
            return "control"
    return "datapath"


def candidates():
    found = []
    for unit in UNITS:
        folder = REPOSITORY / "rtl" / unit
        for path in sorted(folder.rglob("*.sv")):
            lines = path.read_text().splitlines()
            blocks = always_blocks(lines)
            for number, text in enumerate(lines):
                code = code_part(text).strip()
                # Skip strings and reset branches, which every test would catch
                if not code or '"' in code or "rst_n" in code or DECLARATION.match(code):
                    continue
                relative = path.relative_to(REPOSITORY).as_posix()
                found.append((relative, number + 1, unit, classify(lines, number, blocks), text.rstrip()))
    return found


def shuffled(items):
    """Order items with shuf, driven by a byte stream made from a fixed seed."""
    WORK.mkdir(parents=True, exist_ok=True)
    source = WORK / "random_source.bin"
    source.write_bytes(random.Random(SEED).randbytes(1 << 20))
    keys = "\n".join(f"{file}:{line}" for file, line, *_ in items) + "\n"
    result = subprocess.run(
        ["shuf", f"--random-source={source}"], input=keys, capture_output=True, text=True, check=True
    )
    order = {key: position for position, key in enumerate(result.stdout.split())}
    return sorted(items, key=lambda item: order[f"{item[0]}:{item[1]}"])


def draw(arguments):
    rows = read_table() or []
    taken = {(row["file"], row["line"]) for row in rows}
    # Never draw again a line that left the table, because the draw order is fixed
    retired = set()
    if PRUNED.is_file():
        retired = {(row["file"], row["old"]) for row in csv.DictReader(PRUNED.read_text().splitlines())}
    wanted = {
        "control": TOTAL // 2 - sum(row["class"] == "control" for row in rows),
        "datapath": TOTAL - TOTAL // 2 - sum(row["class"] == "datapath" for row in rows),
    }
    if arguments.count is not None:
        wanted = {"control": arguments.count // 2, "datapath": arguments.count - arguments.count // 2}
    log(f"table has {len(rows)} rows, drawing {wanted['control']} control and {wanted['datapath']} datapath")
    pool = candidates()
    log(f"{len(pool)} candidate lines in {len(UNITS)} unit folders")
    next_id = max((int(row["id"]) for row in rows), default=0) + 1
    for file, line, unit, kind, text in shuffled(pool):
        if wanted[kind] <= 0 or (file, str(line)) in taken or (file, text) in retired:
            continue
        result = mutate(text, random.Random(f"{SEED}:{file}:{line}"))
        if result is None:
            continue
        operator, changed = result
        rows.append(
            {
                "id": str(next_id),
                "file": file,
                "line": str(line),
                "unit": unit,
                "class": kind,
                "operator": operator,
                "old": text,
                "new": changed,
                "test": "",
                "status": "not run",
                "waiver": "",
            }
        )
        log(f"drew {next_id}: {file}:{line} ({kind}, {operator})")
        next_id += 1
        wanted[kind] -= 1
    if any(count > 0 for count in wanted.values()):
        log(f"not enough candidate lines, still missing {wanted}")
    write_table(rows)
    log(f"table now has {len(rows)} rows")
    return 1 if any(count > 0 for count in wanted.values()) else 0


# Run mutants


def build_failed(output):
    return "%Error: Exiting due to" in output or re.search(r"^make(\[\d+\])?: \*\*\*", output, re.M) is not None


def run_one(row, timeout):
    identifier = row["id"]
    folder = WORK / identifier
    if folder.exists():
        shutil.rmtree(folder)
    shutil.copytree(REPOSITORY / "rtl", folder / "rtl")
    target = folder / Path(row["file"])
    if not target.is_file():
        return "line gone"
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].rstrip() != row["old"]:
        return "line gone"
    ending = lines[number][len(lines[number].rstrip("\r\n")) :]
    lines[number] = row["new"] + ending
    target.write_text("".join(lines))

    environment = dict(os.environ)
    environment["SK_RTL_ROOT"] = str(folder / "rtl")
    environment["SK_BUILD_DIR"] = str(folder / "sim")
    command = [sys.executable, "-m", "pytest", "-q", "-x", "-s", "-p", "no:cacheprovider", row["test"]]
    log(f"{identifier}: running {row['test']}")
    started = time.monotonic()
    # Run in its own process group so that a time-out also ends the simulator
    process = subprocess.Popen(
        command,
        cwd=REPOSITORY,
        env=environment,
        stdout=subprocess.PIPE,
        stderr=subprocess.STDOUT,
        text=True,
        start_new_session=True,
    )
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        log(f"{identifier}: timed out after {timeout} s")
        return "timeout"
    (folder / "pytest.log").write_text(output)
    log(f"{identifier}: pytest exit {process.returncode} after {time.monotonic() - started:.0f} s")
    if process.returncode == 0:
        return "survived"
    if process.returncode in (4, 5):
        return "test missing"
    if build_failed(output):
        return "build error"
    return "killed"


def run(arguments):
    rows = read_table()
    if rows is None:
        log(f"no table at {TABLE.relative_to(REPOSITORY)}, run the draw first")
        return 1
    selected = [
        row
        for row in rows
        if (arguments.unit is None or row["unit"] == arguments.unit)
        and (arguments.id is None or row["id"] == str(arguments.id))
    ]
    ready = [row for row in selected if row["test"].strip()]
    log(f"{len(selected)} rows selected, {len(ready)} with a test")
    with ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        results = list(pool.map(lambda row: run_one(row, arguments.timeout), ready))
    for row, status in zip(ready, results):
        row["status"] = status
    write_table(rows)

    # Report every selected row
    print(f"{'id':>3}  {'unit':<9} {'class':<9} {'operator':<17} {'status':<18} location")
    failures = 0
    for row in selected:
        status = row["status"] if row["test"].strip() else "not yet run"
        known = row["waiver"].strip().startswith(KNOWN_ISSUE)
        waived = bool(row["waiver"].strip()) and not known
        if status in ("survived", "timeout", "test missing") and not waived and not known:
            failures += 1
        if status in REMOVABLE:
            failures += 1
        shown = status + (" (waived)" if waived and status != "killed" else "")
        shown = shown + (" (known issue)" if known and status != "killed" else "")
        print(f"{row['id']:>3}  {row['unit']:<9} {row['class']:<9} {row['operator']:<17} {shown:<18} {row['file']}:{row['line']}")
    waivers = sum(bool(row["waiver"].strip()) and not row["waiver"].strip().startswith(KNOWN_ISSUE) for row in rows)
    counts = {status: results.count(status) for status in sorted(set(results))}
    log(f"results {counts}, {len(selected) - len(ready)} not yet run, {waivers} waived")
    if any(status in REMOVABLE for status in results):
        log("rows whose line is gone or that do not build must leave the table: run prune")
    if waivers > WAIVER_LIMIT:
        log(f"{waivers} waivers, at most {WAIVER_LIMIT} are allowed")
        failures += 1
    return 1 if failures else 0


def prune(arguments):
    rows = read_table()
    if rows is None:
        log("no table to prune")
        return 1
    kept = [row for row in rows if row["status"] not in REMOVABLE]
    removed = [row for row in rows if row["status"] in REMOVABLE]
    for row in removed:
        log(f"removing {row['id']} ({row['status']}): {row['file']}:{row['line']}")
    # Keep the removed rows on record, so that later draws skip their lines
    new_file = not PRUNED.is_file()
    with PRUNED.open("a", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n")
        if new_file:
            writer.writeheader()
        for row in removed:
            writer.writerow({column: row.get(column, "") for column in COLUMNS})
    write_table(kept)
    log(f"{len(rows) - len(kept)} rows removed, {len(kept)} kept")
    return 0


def main():
    parser = argparse.ArgumentParser(description="Draw and run one-line RTL mutants.")
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="add rows to the mutant table")
    draw_parser.add_argument("--count", type=int, help="rows to add (default: up to 30 in the table)")
    run_parser = commands.add_parser("run", help="apply each mutant to a copy and run its test")
    run_parser.add_argument("--unit")
    run_parser.add_argument("--id", type=int)
    run_parser.add_argument("--jobs", type=int, default=1)
    run_parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds per mutant")
    commands.add_parser("prune", help="remove rows whose line is gone or that do not build")
    arguments = parser.parse_args()
    handlers = {"draw": draw, "run": run, "prune": prune}
    sys.exit(handlers[arguments.command](arguments))


if __name__ == "__main__":
    main()
