#!/usr/bin/env python3
"""Draws one-line RTL faults with shuf and appends them to mutants.md.

Rows already in the table are kept, so a later draw only adds rows.
"""
import argparse
from concurrent.futures import ThreadPoolExecutor
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("mutants.md")

sys.path.insert(0, str(Path(__file__).parent))
from run import LEFT, locate, read_table  # noqa: E402

# Identifier parts that mark a line as control logic: handshakes, enables, counters,
# pointers and flags that decide when or whether something happens
CONTROL_PARTS = {
    "valid", "vld", "ready", "rdy", "state", "fsm", "count", "cnt", "ptr", "credit", "credits",
    "busy", "pending", "full", "empty", "stall", "hold", "grant", "gnt", "push", "pop", "alloc",
    "evict", "retire", "hit", "replay", "park", "fire", "done", "last", "first", "idle", "flush",
    "en", "enable", "we", "wr", "rd", "sel", "head", "tail", "ack", "start", "kill", "drop",
    "lock", "wait", "inv", "invalidate", "err", "error", "fault", "accept", "issue", "go", "owner",
    "free",
}
# Names that end in these parts carry values even when a control word comes first
DATA_PARTS = {"va", "pa", "addr", "address", "data", "payload", "value", "index", "id"}
CONTROL_SYNTAX = re.compile(r"\bif\s*\(|\bcase\b|==|!=|&&|\|\||!(?!=)")
TARGET = re.compile(r"^\s*(?:assign\s+)?([\w\.]+(?:\[[^\]]*\])*(?:\.[\w\.]+(?:\[[^\]]*\])*)*)\s*(?:<=|=)(?!=)")

# Lines that are declarations, structure or simulation-only text
SKIP = re.compile(
    r"^(logic|wire|reg|bit|int|integer|localparam|parameter|typedef|enum|struct|input|output|inout|"
    r"import|export|module|endmodule|interface|endinterface|modport|begin|default\s*:|always\w*|"
    r"generate|endgenerate|genvar|function|endfunction|task|endtask|property|endproperty|"
    r"sequence|endsequence|assert|assume|cover|bind|initial|final)\b"
    r"|^\)|^\.\w+\s*\(|^\$|^`|^for\s*\(|^end(case)?\b(?!\s*else\s+if)")
RESET = re.compile(r"\bif\s*\(\s*!\s*rst_n\s*\)|\bif\s*\(\s*rst_n\s*==\s*1'b0\s*\)")
SIM_TASK = re.compile(r"\$(display|error|fatal|warning|info|write|finish|stop)\b")
NUMBER = r"-?(?:\d*'[sS]?[hHdDbBoO][\da-fA-FxXzZ_]+|\d[\d_]*)"
CONSTANTS = rf"[{{\s]*{NUMBER}(?:[,{{}}\s]+{NUMBER})*[}}\s]*"
CONSTANT_ROW = re.compile(rf"(=|\breturn)\s*{CONSTANTS};")

# Fixed operator list: (name, pattern, replacement), applied to the code part of a line
STATEMENT = r"^(\s*(?:assign\s+)?[\w\.\[\]:+\-]+\s*(?:<=|=)\s*)(?!.*<=)(.+?)(;\s*)$"
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("ge-to-gt", r">=", ">"),
    ("not-drop", r"!(?!=)", ""),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-'])-(?![-:>])", "+"),
    ("invert-rhs", STATEMENT, r"\1~(\2)\3"),
]


def generated(path):
    first = path.read_text().splitlines()[:1]
    return bool(first) and "generated" in first[0].lower()


def code_lines(path):
    """Yields (number, full line, code part) for every line that is real logic."""
    lines = path.read_text().splitlines()
    in_comment = False
    in_check = None
    sim_only = []
    function_start = None
    skip_numbers = set()

    # Functions that are constant tables are left out whole
    for number, text in enumerate(lines, start=1):
        stripped = text.strip()
        if re.match(r"^function\b", stripped):
            function_start = number
        elif re.match(r"^endfunction\b", stripped) and function_start:
            body = lines[function_start:number - 1]
            constants = sum(1 for line in body if CONSTANT_ROW.search(line))
            if constants >= 3 and constants * 2 >= len(body):
                skip_numbers.update(range(function_start, number + 1))
            function_start = None

    for number, text in enumerate(lines, start=1):
        code = text
        if in_comment:
            if "*/" not in code:
                continue
            code = code.split("*/", 1)[1]
            in_comment = False
        code = re.sub(r"/\*.*?\*/", "", code)
        if "/*" in code:
            code = code.split("/*", 1)[0]
            in_comment = True
        code = code.split("//", 1)[0].rstrip()
        stripped = code.strip()

        # Simulation-only regions
        directive = re.match(r"^`(ifdef|ifndef)\s+(\w+)", stripped)
        if directive:
            sim_name = directive.group(2) in ("SIMULATION", "FORMAL", "VERILATOR")
            synthesis = directive.group(2) == "SYNTHESIS"
            if directive.group(1) == "ifdef":
                sim_only.append([sim_name, synthesis, False])
            else:
                sim_only.append([synthesis, sim_name, False])
            continue
        if re.match(r"^`else\b", stripped) and sim_only:
            sim_only[-1][2] = True
            continue
        if re.match(r"^`endif\b", stripped) and sim_only:
            sim_only.pop()
            continue
        if any(level[1] if level[2] else level[0] for level in sim_only):
            continue
        if number in skip_numbers or not stripped:
            continue

        # Assertions, properties and sequences, which may span lines
        if in_check:
            if re.search(in_check, stripped):
                in_check = None
            continue
        check = re.match(r"^(\w+\s*:\s*)?(assert|assume|cover|property|sequence)\b", stripped)
        if check:
            if check.group(2) in ("property", "sequence"):
                in_check = rf"^end{check.group(2)}\b"
            elif ";" not in stripped:
                in_check = ";"
            continue
        yield number, text, code


def candidate(code):
    stripped = code.strip()
    if SKIP.match(stripped) or RESET.search(stripped) or SIM_TASK.search(stripped):
        return False

    # A sink that only keeps lint quiet drives nothing, so its mutant is equivalent by construction
    if re.match(r"^(assign\s+)?unused\w*\s*=", stripped):
        return False
    if ";" not in stripped and not re.search(r"\bif\s*\(", stripped):
        return False
    return any(re.search(op[1], code) for op in OPERATORS)


def state_names(path):
    """Names of the variables whose type is an enum declared in the unit's own files."""
    unit = path.stem.split("_")[1]
    text = "".join(own.read_text() for own in path.parent.glob(f"abt_{unit}*.sv"))
    text = re.sub(r"//.*", "", text)
    types = re.findall(r"typedef\s+enum\b[^{]*\{[^}]*\}\s*(\w+)\s*;", text)
    names = set()
    for name in types:
        for declaration in re.findall(rf"\b{name}\s+([\w\s,]+);", path.read_text()):
            names.update(word.strip() for word in declaration.split(",") if word.strip())
    return names


def is_control(code, states):
    """Boolean decisions, and assignments to state, handshake, counter or flag names, are control."""
    if CONTROL_SYNTAX.search(code):
        return True
    target = TARGET.match(code)
    if not target:
        return False
    fields = re.sub(r"\[[^\]]*\]", "", target.group(1)).split(".")
    if fields[0] in states or fields[-1] in states:
        return True
    parts = fields[-1].lower().split("_")
    if parts[-1] in DATA_PARTS:
        return False
    return bool(set(parts) & CONTROL_PARTS)


def candidates(files=None):
    control, data = [], []
    paths = [ROOT / name for name in files] if files else (ROOT / "rtl" / "units").glob("abt_*.sv")
    for path in sorted(paths):
        if generated(path):
            continue
        states = state_names(path)
        for number, _, code in code_lines(path):
            if not candidate(code):
                continue
            row = f"{path.relative_to(ROOT)}:{number}"
            (control if is_control(code, states) else data).append(row)
    return control, data


def shuf(rows, count, seed):
    source = f"<(yes {seed})"
    result = subprocess.run(
        ["bash", "-c", f"shuf -n {count} --random-source={source}"],
        input="\n".join(rows) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.split()


def builds(file_name, number, new_line):
    """Lints the whole design with one line changed; True when Verilator accepts it."""
    listed = (ROOT / "rtl" / "abt_tmu.f").read_text().split()
    if file_name not in listed:
        return True
    with tempfile.TemporaryDirectory() as scratch:
        copy = Path(scratch)
        shutil.copytree(ROOT / "rtl", copy / "rtl")
        target = copy / file_name
        lines = target.read_text().splitlines()
        lines[number - 1] = new_line
        target.write_text("\n".join(lines) + "\n")
        lists = ["-f", "rtl/abt_tmu.f"]
        if (copy / "rtl" / "chk.f").exists():
            lists += ["-f", "rtl/chk.f"]
        status = subprocess.run(
            ["verilator", "--lint-only", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
             "--top-module", "abt_tmu", *lists],
            cwd=copy, capture_output=True, text=True)
        return status.returncode == 0


def mutate(file_name, number, text, start, check):
    """Takes the operators that change the line's code in turn, from start, and keeps the first that builds."""
    code_end = len(re.split(r"//|/\*", text, maxsplit=1)[0].rstrip())
    code, comment = text[:code_end], text[code_end:]
    applicable = []
    for name, pattern, replacement in OPERATORS:
        new_code, hits = re.subn(pattern, replacement, code, count=1)
        if hits and new_code != code:
            applicable.append((name, new_code + comment))
    for offset in range(len(applicable)):
        name, new = applicable[(start + offset) % len(applicable)]
        if check and not builds(file_name, number, new):
            continue
        return name, new
    return None, text


def unit_bench(file_name):
    """Names the unit bench that compiles the file, preferring the one named after its unit."""
    unit = Path(file_name).stem.split("_")[1]
    benches = []
    for bench in sorted((ROOT / "dv" / "unit").glob("*/Makefile")):
        lists = bench.read_text() + "".join(path.read_text() for path in bench.parent.glob("*.f"))
        if file_name in lists:
            benches.append(bench.parent.name)
    if unit in benches:
        return f"unit:{unit}"
    return f"unit:{benches[0]}" if benches else ""


def cell(text):
    text = text.strip().replace("|", "\\|")
    return f"`` {text} ``" if "`" in text else f"`{text}`"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--fill", type=int, help="draw what brings the rows that still run back to this many, "
                        "half of them control")
    parser.add_argument("--table", default=str(TABLE), help="table to append to")
    parser.add_argument("--seed", default="abbeyleix")
    parser.add_argument("--no-build-check", action="store_true", help="take the first operator without linting")
    parser.add_argument("--list", action="store_true", help="print the candidate counts and draw nothing")
    parser.add_argument("--files", nargs="+", help="draw only from these files (rtl/units/abt_decode.sv, ...)")
    args = parser.parse_args()

    missing = [name for name in args.files or [] if not (ROOT / name).is_file()]
    if missing:
        parser.error(f"no such file: {' '.join(missing)}")
    control, data = candidates(args.files)
    if args.list:
        print(f"{len(control)} control and {len(data)} data lines")
        return

    table = Path(args.table)
    existing = table.read_text().splitlines() if table.exists() else []
    rows = [line for line in existing if re.match(r"^\| M\d+ ", line)]
    next_id = 1 + max((int(line.split("|")[1].strip()[1:]) for line in rows), default=0)

    # A line already in the table is not drawn again, also when it has moved since
    taken = {line.split("|")[2].strip() for line in rows}
    table_rows = read_table(table) if rows else []
    for row in table_rows:
        found = locate(ROOT, row)
        if found is not None:
            taken.add(f"{row['location'].split(':')[0]}:{found[0] + 1}")
    control = [row for row in control if row not in taken]
    data = [row for row in data if row not in taken]

    control_count = args.count // 2
    data_count = args.count - control_count
    if args.fill is not None:
        running = [row for row in table_rows if row["result"] not in LEFT and locate(ROOT, row) is not None]
        control_count = max(0, args.fill // 2 - sum(row["kind"] == "control" for row in running))
        data_count = max(0, args.fill - args.fill // 2 - sum(row["kind"] == "data" for row in running))
        print(f"{len(running)} rows still run; drawing {control_count} control and {data_count} data lines")
    drawn = [(row, "control") for row in shuf(control, control_count, args.seed + "-control")]
    drawn += [(row, "data") for row in shuf(data, data_count, args.seed + "-data")]

    if not existing:
        existing = [
            "# Mutants",
            "",
            "These are deliberate test bugs. Each row is one line of the RTL changed on a",
            "copy of the tree by dv/mutants/run.py, never in the product. A row is killed",
            "when its test fails, including by the testbench's cycle watchdog. A build",
            "error or a wall-clock time-out is not a kill.",
            "",
            "The test is a unit bench (unit:<bench>, dv/unit/<bench>) or a top-level",
            "module (top:<module>, dv/tb/tests/<module>.py). Every test also runs on an",
            "unchanged copy, and only a test case that passes there counts as a kill.",
            "`make mutants` runs every row and `make mutants MUTANT_UNITS=\"fe ret\"` the",
            "rows of the named units. The lines were drawn by dv/mutants/draw.py, and a",
            "later draw only adds rows. A row that does not build or whose line is gone",
            "moves to the list at the end.",
            "",
            "| Id | Location | Kind | Operator | Old text | New text | Test | Result |",
            "|---|---|---|---|---|---|---|---|",
        ]
    # Each row lints on its own, so four rows are checked at once
    def pick(index):
        row, _ = drawn[index]
        file_name, number = row.split(":")
        text = (ROOT / file_name).read_text().splitlines()[int(number) - 1]
        return text, mutate(file_name, int(number), text, next_id + index, not args.no_build_check)

    with ThreadPoolExecutor(max_workers=4) as pool:
        picked = list(pool.map(pick, range(len(drawn))))

    # New rows go at the end of the first table
    end = next(index for index, line in enumerate(existing) if line.startswith("| Id "))
    while end < len(existing) and existing[end].startswith("|"):
        end += 1
    added = []
    for (row, kind), (text, (operator, new)) in zip(drawn, picked):
        file_name = row.split(":")[0]
        if operator is None:
            print(f"no operator builds on {row}, line left out")
            continue
        added.append(f"| M{next_id:02d} | {row} | {kind} | {operator} | {cell(text)} | {cell(new)} | {unit_bench(file_name)} | waiting |")
        next_id += 1
    existing[end:end] = added
    table.write_text("\n".join(existing) + "\n")
    for line in added:
        print(line)


if __name__ == "__main__":
    main()
