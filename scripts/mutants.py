#!/usr/bin/env python3
# =============================================================================
# mutants.py  Draws and runs one-line RTL mutants
# =============================================================================
"""Draws one-line RTL faults into dv/mutants/table.csv and runs them.

  mutants.py draw --test UNIT=TEST ... UNIT ...
  mutants.py run [--build-dir DIR] [--jobs N] [--only ID ...]

Run from the repository root. Every mutant is applied to its own copy of
rtl/ in the build folder, never to rtl/ itself.

The test column names a registered test, an equivalence proof as
eqy:formal/<name>.eqy, or the word waived. A proof runs in the mutant's copy,
where rtl/ holds the mutant and gold_rtl/ the design, and counts only when
eqy exits with 0. At most two rows may be waived.
"""

import argparse
import concurrent.futures
import csv
import hashlib
import io
import os
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

TABLE = Path("dv/mutants/table.csv")
ENABLED = Path("dv/mutants/enabled.txt")
COLUMNS = ["id", "unit", "file", "line", "old_text", "new_text", "test"]
RTL = Path("rtl")
EQY = os.environ.get("EQY", "eqy")
PROOF_PREFIX = "eqy:"
WAIVED = "waived"
MAX_WAIVED = 2
SEED = "pagosa-mutants"
NEAR_LINES = 25

# -----------------------------------------------------------------------------
# Line classifier
# -----------------------------------------------------------------------------
BLOCK_START = re.compile(r"^\s*(always_ff|always_comb|always_latch|always)\b")
ASSIGN_START = re.compile(r"^\s*assign\b")
OPENERS = re.compile(r"\b(begin|case|casez|casex|fork)\b")
CLOSERS = re.compile(r"\b(end|endcase|join|join_any|join_none)\b")
SKIP_LINE = re.compile(
    r"\$(display|write|error|fatal|warning|info|finish|stop|strobe|monitor)\b"
    r"|\b(assert|assume|cover|property|sequence|for|foreach|while|repeat)\b")
# A bare reset test is left out: every test with a reset kills its inversion.
RESET_TEST = re.compile(r"^\s*(end\s+)?(else\s+)?if\s*\(\s*!?\s*\w*(rst|reset)\w*(\[\d+\])?\s*\)")
IDENTIFIER = re.compile(r"\b[A-Za-z_][A-Za-z0-9_]*\b")

# An identifier is control when one of its words is in this set.
CONTROL_WORDS = {
    "state", "fsm", "st", "next", "count", "cnt", "counter", "valid", "vld",
    "ready", "rdy", "enable", "en", "ena", "req", "ack", "grant", "gnt",
    "busy", "done", "start", "stop", "stall", "credit", "credits", "full",
    "empty", "phase", "last", "first", "flush", "restart", "rst", "reset",
    "load", "sel", "select", "mode", "timeout", "watchdog", "pending",
    "active", "idle", "slot", "ptr", "pointer", "wr", "rd", "we", "re",
    "swap", "lock", "hold", "init", "level", "run", "skip", "force",
    "forced", "refresh", "tick", "timer", "wait", "inflight", "occupancy",
}


def strip_comment(text):
    position = text.find("//")
    return (text, "") if position < 0 else (text[:position], text[position:])


def is_control(code):
    for name in IDENTIFIER.findall(code):
        words = [word.lower() for word in name.split("_") if word]
        if any(word in CONTROL_WORDS for word in words):
            return True
    return bool(re.match(r"^\s*(end\s+)?(else\s+)?(if|unique|priority|case)\b", code))


def logic_lines(lines):
    """Yields (number, code) for lines inside always blocks and assigns."""
    depth = 0
    inside = None
    began = False
    for number, raw in enumerate(lines, start=1):
        code, _ = strip_comment(raw)
        if inside is None:
            if BLOCK_START.match(code):
                inside, depth, began = "block", 0, False
            elif ASSIGN_START.match(code):
                inside = "assign"
            else:
                continue
        opened = len(OPENERS.findall(code))
        closed = len(CLOSERS.findall(code))
        depth += opened - closed
        began = began or opened > 0
        yield number, code

        if inside == "assign" and ";" in code:
            inside = None
        elif inside == "block":
            if began and depth <= 0:
                inside = None
            elif not began and code.rstrip().endswith(";"):
                following = next((line for line in lines[number:] if line.strip()), "")
                if not re.match(r"^\s*else\b", following):
                    inside = None


# -----------------------------------------------------------------------------
# Fault operators
# -----------------------------------------------------------------------------
def bracket_depths(code):
    depths, depth = [], 0
    for char in code:
        if char == "[":
            depth += 1
        depths.append(depth)
        if char == "]":
            depth -= 1
    return depths


def replace_first(pattern, replacement, outside_brackets=False):
    def operator(code):
        depths = bracket_depths(code)
        for match in re.finditer(pattern, code):
            if outside_brackets and depths[match.start()]:
                continue
            new = replacement(match) if callable(replacement) else replacement
            if new is None or new == match.group(0):
                continue
            return code[:match.start()] + new + code[match.end():]
        return None
    return operator


def step_literal(match):
    width, base = match.group("width"), match.group("base")
    digits = match.group("digits") or match.group("plain")
    if width == "1" and base:
        return None
    radix = {"d": 10, "h": 16, "b": 2, "o": 8}[base.lower()[-1]] if base else 10
    value = int(digits.replace("_", ""), radix)
    limit = (1 << int(width)) - 1 if width else None
    value = value + 1 if value == 0 or (limit is not None and value < limit) else value - 1
    text = {10: str, 16: lambda v: format(v, "x"), 2: lambda v: format(v, "b"),
            8: lambda v: format(v, "o")}[radix](value)
    if digits != digits.lower():
        text = text.upper()
    return f"{width or ''}{base or ''}{text}"


def negate_condition(code):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    depth = 0
    for position in range(match.end() - 1, len(code)):
        depth += {"(": 1, ")": -1}.get(code[position], 0)
        if depth == 0:
            inner = code[match.end():position]
            return f"{code[:match.end()]}!({inner}){code[position:]}"
    return None


def step_index(match):
    index = int(match.group(2))
    return f"{match.group(1)}[{index - 1 if index > 0 else index + 1}]"


# The list is fixed: new operators go at the end so earlier draws stay valid.
OPERATORS = [
    ("eq_to_ne", replace_first(r"(?<![=!<>])==(?![=?])", "!=")),
    ("ne_to_eq", replace_first(r"!=(?![=?])", "==")),
    ("lt_to_le", replace_first(r"(?<![<])<(?![<=])", "<=")),
    ("gt_to_ge", replace_first(r"(?<![>=\-])>(?![>=])", ">=")),
    ("and_to_or", replace_first(r"&&", "||")),
    ("or_to_and", replace_first(r"\|\|", "&&")),
    ("add_to_sub", replace_first(r"(?<=[\w)\]'\s])\+(?![+:=])", "-", outside_brackets=True)),
    ("sub_to_add", replace_first(r"(?<=[\w)\]]\s)-(?![-:=>])|(?<=[\w)\]])-(?![-:=>])", "+",
                                 outside_brackets=True)),
    ("swap_bit", replace_first(r"1'b[01]", lambda m: "1'b0" if m.group(0) == "1'b1" else "1'b1")),
    ("drop_not", replace_first(r"[~!](?=[\w(])", "")),
    ("step_constant", replace_first(
        r"(?<![\w'.$])(?:(?P<width>\d+)?(?P<base>'[sS]?[dDhHbBoO])(?P<digits>[0-9a-fA-F_]+)"
        r"|(?P<plain>\d+))(?![\w'.])",
        step_literal, outside_brackets=True)),
    ("step_index", replace_first(r"(\b[A-Za-z_]\w*)\[(\d+)\]", step_index)),
    ("negate_if", negate_condition),
]


def mutations(code):
    found = []
    for name, operator in OPERATORS:
        new = operator(code)
        if new is not None and new != code:
            found.append((name, new))
    return found


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------
def read_table():
    if not TABLE.is_file():
        sys.exit(f"error: {TABLE} is missing")
    text = TABLE.read_text()
    body = [line for line in text.splitlines() if not line.startswith("#")]
    rows = list(csv.DictReader(io.StringIO("\n".join(body) + "\n")))
    if body and next(csv.reader([body[0]])) != COLUMNS:
        sys.exit(f"error: {TABLE} must have the columns {','.join(COLUMNS)}")
    seen = set()
    for row in rows:
        if any(row.get(column) in (None, "") for column in COLUMNS[:6]):
            sys.exit(f"error: {TABLE}: incomplete row {row}")
        if row["id"] in seen:
            sys.exit(f"error: {TABLE}: id {row['id']} is used twice")
        seen.add(row["id"])
    return rows


def read_enabled():
    if not ENABLED.is_file():
        sys.exit(f"error: {ENABLED} is missing")
    units = set()
    for line in ENABLED.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            units.add(line)
    return units


# -----------------------------------------------------------------------------
# draw
# -----------------------------------------------------------------------------
def random_source(path, seed, size=1 << 20):
    data = bytearray()
    counter = 0
    while len(data) < size:
        data += hashlib.sha256(f"{seed}:{counter}".encode()).digest()
        counter += 1
    path.write_bytes(bytes(data))


def shuffled(items, source):
    result = subprocess.run(
        ["shuf", f"--random-source={source}"], input="\n".join(items) + "\n",
        capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    taken |= {(row["file"], row["old_text"]) for row in rows}
    units = [unit.removeprefix("rtl/").strip("/") for unit in args.units]
    tests = dict(item.split("=", 1) for item in args.test)
    for unit in units:
        if not (RTL / unit).is_dir():
            sys.exit(f"error: rtl/{unit} is not a unit folder")
        if not tests.get(unit, args.default_test):
            sys.exit(f"error: no test named for unit {unit} (--test {unit}=NAME)")

    pools = {"control": [], "datapath": []}
    candidates = {}
    for unit in units:
        for path in sorted((RTL / unit).rglob("*.sv")):
            # Checkers and packages hold no design logic to break.
            if path.name.endswith(("_assert.sv", "_pkg.sv")):
                continue
            lines = path.read_text().splitlines()
            for number, code in logic_lines(lines):
                if SKIP_LINE.search(code) or RESET_TEST.match(code) or not code.strip():
                    continue
                found = mutations(code)
                old_text = lines[number - 1].strip()
                if not found or (str(path), str(number)) in taken or (str(path), old_text) in taken:
                    continue
                key = f"{path}:{number}"
                candidates[key] = (unit, path, number, lines[number - 1], found)
                pools["control" if is_control(code) else "datapath"].append(key)

    wanted = {"control": args.count // 2, "datapath": args.count - args.count // 2}
    with tempfile.TemporaryDirectory() as folder:
        source = Path(folder) / "random"
        random_source(source, args.seed)
        picked = {kind: shuffled(sorted(pools[kind]), source)[:wanted[kind]] for kind in pools}
    for kind in pools:
        print(f"{kind}: {len(pools[kind])} candidate lines, {len(picked[kind])} drawn")
        if len(picked[kind]) < wanted[kind]:
            sys.exit(f"error: only {len(picked[kind])} {kind} lines for {wanted[kind]} mutants")

    numbers = [int(row["id"].lstrip("m")) for row in rows if row["id"].lstrip("m").isdigit()]
    next_id = max(numbers, default=0) + 1
    new_rows = []
    for key in picked["control"] + picked["datapath"]:
        unit, path, number, raw, found = candidates[key]
        digest = hashlib.sha256(f"{path}:{number}:{raw.strip()}".encode()).digest()
        _, code = found[int.from_bytes(digest[:4], "big") % len(found)]
        _, comment = strip_comment(raw)
        new_rows.append({
            "id": f"m{next_id:03d}", "unit": unit, "file": str(path), "line": number,
            "old_text": raw.strip(), "new_text": (code + comment).strip(),
            "test": tests.get(unit, args.default_test)})
        next_id += 1

    text = TABLE.read_text()
    with TABLE.open("a", newline="") as out:
        if text and not text.endswith("\n"):
            out.write("\n")
        writer = csv.DictWriter(out, fieldnames=COLUMNS, lineterminator="\n")
        writer.writerows(new_rows)
    for row in new_rows:
        print(f"{row['id']}  {row['file']}:{row['line']}  {row['old_text']}  ->  {row['new_text']}")
    return 0


# -----------------------------------------------------------------------------
# run
# -----------------------------------------------------------------------------
def make_tree(folder, build_dir):
    """Copies rtl/ into folder and links every other entry of the root."""
    if folder.exists() or folder.is_symlink():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    shutil.copytree(RTL, folder / "rtl")
    # The copy builds in its own build/, so no build folder may be linked in.
    skipped = {"rtl", ".git", "build"}
    build_path = Path(build_dir).resolve()
    if build_path.is_relative_to(Path.cwd().resolve()) and build_path != Path.cwd().resolve():
        skipped.add(build_path.relative_to(Path.cwd().resolve()).parts[0])
    for entry in Path(".").iterdir():
        if entry.name in skipped:
            continue
        (folder / entry.name).symlink_to(entry.resolve())


def apply_mutant(folder, row):
    path = folder / row["file"]
    if not path.is_file():
        return f"{row['file']} is gone"
    lines = path.read_text().splitlines(keepends=True)
    target = int(row["line"])
    if 1 <= target <= len(lines) and lines[target - 1].strip() == row["old_text"]:
        matches = [target]
    else:
        low, high = max(1, target - NEAR_LINES), min(len(lines), target + NEAR_LINES)
        matches = [number for number in range(low, high + 1)
                   if lines[number - 1].strip() == row["old_text"]]
    if len(matches) != 1:
        return f"old text matches {len(matches)} lines near line {target}"
    line = lines[matches[0] - 1]
    indent = line[:len(line) - len(line.lstrip())]
    ending = "\n" if line.endswith("\n") else ""
    lines[matches[0] - 1] = indent + row["new_text"] + ending
    path.write_text("".join(lines))
    return ""


def run_test(folder, test, timeout):
    environment = {key: value for key, value in os.environ.items()
                   if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}
    status = folder / "build" / "mutant-test.status"
    log = folder / "mutant.log"
    with log.open("w") as out:
        try:
            subprocess.run(
                ["make", "--no-print-directory", "-C", str(folder), "BUILD_DIR=build",
                 f"mutant-test-{test}"],
                stdout=out, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                env=environment, timeout=timeout, check=False)
        except subprocess.TimeoutExpired:
            return "timeout", f"no result after {timeout} s"
    try:
        words = status.read_text().split(None, 1)
    except OSError:
        return "error", f"no result, see {log}"
    return (words[0], words[1].strip() if len(words) > 1 else "") if words else ("error", "empty status")


def run_proof(folder, proof, row, jobs, timeout):
    """Runs an eqy proof of the design against the mutant in folder."""
    if not Path(proof).is_file():
        return "error", f"{proof} is missing"
    # A proof that does not read the mutated file would pass on any mutant.
    if row["file"] not in Path(proof).read_text():
        return "error", f"{proof} does not read {row['file']}"
    (folder / "gold_rtl").symlink_to(RTL.resolve())
    log = folder / "mutant.log"
    with log.open("w") as out:
        try:
            result = subprocess.run(
                [EQY, "-f", "-j", str(jobs), "-d", "build/eqy", proof], cwd=folder,
                stdout=out, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                timeout=timeout, check=False)
        except FileNotFoundError:
            return "error", f"{EQY} is not installed"
        except subprocess.TimeoutExpired:
            return "timeout", f"no result after {timeout} s"
    if result.returncode == 0:
        return "equivalent", ""
    return "unproved", f"eqy exit {result.returncode}, see {log}"


def run(args):
    rows = read_table()
    enabled = read_enabled()
    for unit in sorted(enabled):
        if not (RTL / unit).is_dir():
            sys.exit(f"error: {ENABLED} names {unit}, which has no folder in rtl/")
    rows = [row for row in rows if row["unit"] in enabled]
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    root = Path(args.build_dir) / "mutants"
    root.mkdir(parents=True, exist_ok=True)

    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # Baselines: each test must pass on the design before it can kill.
        tests = sorted({row["test"] for row in rows if row["test"]
                        and row["test"] != WAIVED and not row["test"].startswith(PROOF_PREFIX)})
        baseline = {}
        for test in tests:
            make_tree(root / f"base-{test}", args.build_dir)
        futures = {pool.submit(run_test, root / f"base-{test}", test, args.timeout): test
                   for test in tests}
        for future in concurrent.futures.as_completed(futures):
            baseline[futures[future]] = future.result()

        def one(row):
            if not row["test"]:
                return "error", "no test named"
            if row["test"] == WAIVED:
                return "waived", ""
            proof = row["test"].removeprefix(PROOF_PREFIX) if row["test"].startswith(PROOF_PREFIX) else ""
            if not proof:
                word, detail = baseline[row["test"]]
                if word != "pass":
                    return "error", f"{row['test']} does not pass on the design ({word} {detail})"
            if row["new_text"] == row["old_text"]:
                return "error", "new text equals old text"
            folder = root / row["id"]
            make_tree(folder, args.build_dir)
            problem = apply_mutant(folder, row)
            if problem:
                return "error", problem
            if proof:
                return run_proof(folder, proof, row, args.proof_jobs, args.timeout)
            return run_test(folder, row["test"], args.timeout)

        futures = {pool.submit(one, row): row["id"] for row in rows}
        for future in concurrent.futures.as_completed(futures):
            results[futures[future]] = future.result()

    killed, failed, waived = 0, 0, 0
    lines = []
    for row in rows:
        word, detail = results[row["id"]]
        place = f"{row['file']}:{row['line']}"
        if word == "fail":
            killed += 1
            lines.append(f"killed    {row['id']}  {row['test']:<20} {place}")
        elif word == "equivalent":
            killed += 1
            lines.append(f"equal     {row['id']}  {row['test']:<20} {place}")
        elif word == "waived":
            waived += 1
            lines.append(f"waived    {row['id']}  {row['test']:<20} {place}")
        elif word == "pass":
            failed += 1
            lines.append(f"survived  {row['id']}  {row['test']:<20} {place}")
        else:
            failed += 1
            lines.append(f"error     {row['id']}  {row['test']:<20} {place}  {word}: {detail}")
    if not rows:
        lines.append(f"no mutant rows for the units in {ENABLED}")
    # The limit holds for the whole table, whatever was selected to run.
    waived_rows = [row["id"] for row in read_table() if row["test"] == WAIVED]
    if len(waived_rows) > MAX_WAIVED:
        failed += 1
        lines.append(f"error     {len(waived_rows)} rows waived ({' '.join(waived_rows)}), "
                     f"at most {MAX_WAIVED} allowed")
    counts = f"{killed} passed, {failed} failed, {waived} waived"
    for line in lines:
        print(line)
    print(counts)
    (root / "summary.txt").write_text("\n".join(lines + [counts]) + "\n")
    return 1 if failed else 0


# -----------------------------------------------------------------------------
# Command line
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(prog="mutants.py", description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    commands = parser.add_subparsers(dest="step", required=True)

    step = commands.add_parser("draw", help="draw new rows into the table")
    step.add_argument("units", nargs="+", help="unit folders under rtl/")
    step.add_argument("--count", type=int, default=30)
    step.add_argument("--test", action="append", default=[], metavar="UNIT=TEST")
    step.add_argument("--default-test", default="")
    step.add_argument("--seed", default=SEED)
    step.set_defaults(handler=draw)

    step = commands.add_parser("run", help="run the rows of the enabled units")
    step.add_argument("--build-dir", default="build")
    step.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    step.add_argument("--timeout", type=float, default=1800)
    step.add_argument("--proof-jobs", type=int, default=1, help="partitions an eqy proof runs at once")
    step.add_argument("--only", nargs="*", metavar="ID")
    step.set_defaults(handler=run)

    args = parser.parse_args()
    if not Path("Makefile").is_file() or not RTL.is_dir():
        sys.exit("error: run mutants.py from the repository root")
    return args.handler(args)


if __name__ == "__main__":
    sys.exit(main())
