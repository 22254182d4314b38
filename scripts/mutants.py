#!/usr/bin/env python3
# =============================================================================
# mutants.py  Draws and runs one-line RTL mutants
# =============================================================================
"""Draws one-line RTL faults into dv/mutants/table.csv and runs them.

The test column names a registered test, an eqy proof as eqy:FILE or the word
waived. Every mutant is applied to its own copy of rtl/, never to rtl/.
"""

import argparse, csv, hashlib, os, re, shutil, subprocess, sys, tempfile
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

TABLE = Path("dv/mutants/table.csv")
ENABLED = Path("dv/mutants/enabled.txt")
COLUMNS = ["id", "unit", "file", "line", "old_text", "new_text", "test"]
RTL = Path("rtl")
EQY = os.environ.get("EQY", "eqy")
MAX_WAIVED = 2
NEAR_LINES = 25

def fail(message):
    sys.exit(f"error: {message}")

# -----------------------------------------------------------------------------
# Line classifier
# -----------------------------------------------------------------------------
BLOCK_START = re.compile(r"^\s*(always_ff|always_comb|always_latch|always|assign)\b")
OPENERS = re.compile(r"\b(begin|case|casez|casex|fork)\b")
CLOSERS = re.compile(r"\b(end|endcase|join|join_any|join_none)\b")
SKIP_LINE = re.compile(r"\$(display|write|error|fatal|warning|info|finish|stop|strobe|monitor)\b"
                       r"|\b(assert|assume|cover|property|sequence|for|foreach|while|repeat)\b")
# A bare reset test is left out: every test with a reset kills its inversion.
RESET_TEST = re.compile(r"^\s*(end\s+)?(else\s+)?if\s*\(\s*!?\s*\w*(rst|reset)\w*(\[\d+\])?\s*\)")
CONTROL_START = re.compile(r"^\s*(end\s+)?(else\s+)?(if|unique|priority|case)\b")
CONTROL_WORDS = set("""state fsm st next count cnt counter valid vld ready rdy enable en ena
    req ack grant gnt busy done start stop stall credit credits full empty phase last first
    flush restart rst reset load sel select mode timeout watchdog pending active idle slot
    ptr pointer wr rd we re swap lock hold init level run skip force forced refresh tick
    timer wait inflight occupancy""".split())

def is_control(code):
    names = re.findall(r"\b[A-Za-z_]\w*\b", code)
    words = {word.lower() for name in names for word in name.split("_")}
    return bool(words & CONTROL_WORDS or CONTROL_START.match(code))

def logic_lines(lines):
    """Yields (number, code) for the lines of always blocks and assigns."""
    inside = None
    for number, raw in enumerate(lines, start=1):
        code = raw.partition("//")[0]
        start = BLOCK_START.match(code)
        if inside is None and not start:
            continue
        if inside is None:
            inside = "assign" if start.group(1) == "assign" else "block"
            depth, began = 0, False
        opened, closed = len(OPENERS.findall(code)), len(CLOSERS.findall(code))
        depth, began = depth + opened - closed, began or opened > 0
        yield number, code
        if inside == "assign" and ";" in code or inside == "block" and began and depth <= 0:
            inside = None
        elif inside == "block" and not began and code.rstrip().endswith(";"):
            following = next((line for line in lines[number:] if line.strip()), "")
            inside = inside if re.match(r"^\s*else\b", following) else None

# -----------------------------------------------------------------------------
# Fault operators
# -----------------------------------------------------------------------------
def replace_first(pattern, replacement, outside_brackets=False):
    def operator(code):
        depths, depth = [], 0
        for char in code:
            depth += char == "["
            depths.append(depth)
            depth -= char == "]"
        for match in re.finditer(pattern, code):
            new = replacement(match) if callable(replacement) else replacement
            inside = outside_brackets and depths[match.start()]
            if new not in (None, match.group(0)) and not inside:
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
    value += 1 if value == 0 or (width and value < (1 << int(width)) - 1) else -1
    text = format(value, {10: "d", 16: "x", 2: "b", 8: "o"}[radix])
    return f"{width or ''}{base or ''}{text.upper() if digits != digits.lower() else text}"

def negate_condition(code):
    match = re.search(r"\bif\s*\(", code)
    depth = 0
    for position in range(match.end() - 1, len(code)) if match else []:
        depth += {"(": 1, ")": -1}.get(code[position], 0)
        if depth == 0:
            return f"{code[:match.end()]}!({code[match.end():position]}){code[position:]}"
    return None

def step_index(match):
    index = int(match.group(2))
    return f"{match.group(1)}[{index - 1 if index > 0 else index + 1}]"


# The list is fixed: new operators go at the end so earlier draws stay valid.
OPERATORS = [
    replace_first(r"(?<![=!<>])==(?![=?])", "!="),
    replace_first(r"!=(?![=?])", "=="),
    replace_first(r"(?<![<])<(?![<=])", "<="),
    replace_first(r"(?<![>=\-])>(?![>=])", ">="),
    replace_first(r"&&", "||"),
    replace_first(r"\|\|", "&&"),
    replace_first(r"(?<=[\w)\]'\s])\+(?![+:=])", "-", outside_brackets=True),
    replace_first(r"(?<=[\w)\]]\s)-(?![-:=>])|(?<=[\w)\]])-(?![-:=>])", "+", outside_brackets=True),
    replace_first(r"1'b[01]", lambda m: "1'b0" if m.group(0) == "1'b1" else "1'b1"),
    replace_first(r"[~!](?=[\w(])", ""),
    replace_first(r"(?<![\w'.$])(?:(?P<width>\d+)?(?P<base>'[sS]?[dDhHbBoO])"
                  r"(?P<digits>[0-9a-fA-F_]+)|(?P<plain>\d+))(?![\w'.])",
                  step_literal, outside_brackets=True),
    replace_first(r"(\b[A-Za-z_]\w*)\[(\d+)\]", step_index),
    negate_condition,
]

# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------
def read_table():
    if not TABLE.is_file():
        fail(f"{TABLE} is missing")
    table = [row for row in csv.reader(line for line in TABLE.read_text().splitlines()
                                       if not line.startswith("#")) if row]
    if not table or table[0] != COLUMNS:
        fail(f"{TABLE} must have the columns {','.join(COLUMNS)}")
    for row in table[1:]:
        if len(row) != len(COLUMNS) or "" in row[:6]:
            fail(f"{TABLE}: incomplete row {row}")
    rows = [dict(zip(COLUMNS, row)) for row in table[1:]]
    if len({row["id"] for row in rows}) != len(rows):
        fail(f"{TABLE}: an id is used twice")
    return rows

def changed_lines(revision):
    """Returns the lines of each RTL file added or changed since revision."""
    diff = subprocess.run(["git", "diff", "-U0", "--no-color", revision, "--", str(RTL)],
                          capture_output=True, text=True)
    if diff.returncode != 0:
        fail(f"git diff against {revision} failed: {diff.stderr.strip()}")
    lines, path = {}, None
    for line in diff.stdout.splitlines():
        if line.startswith("+++ "):
            path = line[6:] if line.startswith("+++ b/") else None
        elif line.startswith("@@") and path:
            start, _, count = re.match(r"@@ -\S+ \+(\d+)(,(\d+))? @@", line).groups()
            first, count = int(start), 1 if count is None else int(count)
            lines.setdefault(path, set()).update(range(first, first + count))
    return lines

def draw(args):
    rows = read_table()
    taken = {(row["file"], row[key]) for row in rows for key in ("line", "old_text")}
    tests = dict(item.split("=", 1) for item in args.test)
    changed = changed_lines(args.changed) if args.changed else None
    pools, candidates = {"control": [], "datapath": []}, {}
    for unit in [unit.removeprefix("rtl/").strip("/") for unit in args.units]:
        if not (RTL / unit).is_dir() or not tests.get(unit):
            fail(f"rtl/{unit} is no unit folder or has no test (--test {unit}=NAME)")
        # Checkers and packages hold no design logic to break.
        for path in sorted((RTL / unit).rglob("*.sv")):
            if path.name.endswith(("_assert.sv", "_pkg.sv")):
                continue
            lines = path.read_text().splitlines()
            for number, code in logic_lines(lines):
                if changed is not None and number not in changed.get(str(path), ()):
                    continue
                key, old_text = f"{path}:{number}", lines[number - 1].strip()
                if (SKIP_LINE.search(code) or RESET_TEST.match(code) or not code.strip()
                        or {(str(path), str(number)), (str(path), old_text)} & taken):
                    continue
                found = [new for new in map(lambda operator: operator(code), OPERATORS)
                         if new not in (None, code)]
                if found:
                    candidates[key] = (unit, path, number, lines[number - 1], found)
                    pools["control" if is_control(code) else "datapath"].append(key)

    picked = []
    with tempfile.TemporaryDirectory() as folder:
        source = Path(folder) / "random"
        source.write_bytes(b"".join(hashlib.sha256(f"{args.seed}:{counter}".encode()).digest()
                                    for counter in range((1 << 20) // 32)))
        for kind, wanted in ("control", args.count // 2), ("datapath", args.count - args.count // 2):
            shuffled = subprocess.run(["shuf", f"--random-source={source}"], capture_output=True,
                                      input="\n".join(sorted(pools[kind])) + "\n", text=True, check=True)
            picked += shuffled.stdout.split()[:wanted]
            print(f"{kind}: {len(pools[kind])} candidate lines, {len(shuffled.stdout.split()[:wanted])} drawn")
            if len(pools[kind]) < wanted:
                fail(f"only {len(pools[kind])} {kind} lines for {wanted} mutants")

    next_id = max([int(row["id"][1:]) for row in rows if row["id"][1:].isdigit()], default=0) + 1
    new_rows = []
    for key in picked:
        unit, path, number, raw, found = candidates[key]
        digest = hashlib.sha256(f"{path}:{number}:{raw.strip()}".encode()).digest()
        code = found[int.from_bytes(digest[:4], "big") % len(found)]
        comment = raw[len(raw.partition("//")[0]):]
        new_rows.append([f"m{next_id + len(new_rows):03d}", unit, str(path), number, raw.strip(),
                         (code + comment).strip(), tests.get(unit)])
    with TABLE.open("a", newline="") as out:
        out.write("" if TABLE.read_text().endswith("\n") else "\n")
        csv.writer(out, lineterminator="\n").writerows(new_rows)
    for row in new_rows:
        print(f"{row[0]}  {row[2]}:{row[3]}  {row[4]}  ->  {row[5]}")
    return 0

# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------
def make_tree(folder, skipped):
    """Copies rtl/ into folder and links every other entry of the root."""
    shutil.rmtree(folder, ignore_errors=True)
    shutil.copytree(RTL, folder / "rtl")
    for entry in Path(".").iterdir():
        if entry.name not in skipped:
            (folder / entry.name).symlink_to(entry.resolve())

def apply_mutant(folder, row):
    path = folder / row["file"]
    if not path.is_file():
        return f"{row['file']} is gone"
    lines = path.read_text().splitlines(keepends=True)
    target = int(row["line"])
    near = range(max(1, target - NEAR_LINES), min(len(lines), target + NEAR_LINES) + 1)
    if 1 <= target <= len(lines) and lines[target - 1].strip() == row["old_text"]:
        near = [target]
    matches = [number for number in near if lines[number - 1].strip() == row["old_text"]]
    if len(matches) != 1:
        return f"old text matches {len(matches)} lines near line {target}"
    line = lines[matches[0] - 1]
    indent, ending = line[:len(line) - len(line.lstrip())], line[len(line.rstrip("\n")):]
    lines[matches[0] - 1] = indent + row["new_text"] + ending
    path.write_text("".join(lines))
    return ""

def judge(folder, test, file, args):
    """Runs the test or proof in folder and returns its outcome and detail."""
    log, proof = folder / "mutant.log", Path(test.removeprefix("eqy:"))
    if test.startswith("eqy:"):
        if not proof.is_file():
            return "error", f"{proof} is missing"
        # A proof that does not read the mutated file would pass on any mutant.
        if file not in proof.read_text():
            return "error", f"{proof} does not read {file}"
        (folder / "gold_rtl").symlink_to(RTL.resolve())
        command, env = [EQY, "-f", "-j", str(args.proof_jobs), "-d", "build/eqy", str(proof)], None
    else:
        command = ["make", "--no-print-directory", "BUILD_DIR=build", f"mutant-test-{test}"]
        env = {key: value for key, value in os.environ.items()
               if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}
    try:
        with log.open("w") as out:
            code = subprocess.run(command, cwd=folder, stdout=out, stderr=subprocess.STDOUT,
                                  stdin=subprocess.DEVNULL, env=env, timeout=args.timeout).returncode
    except subprocess.TimeoutExpired:
        return "timeout", f"no result after {args.timeout} s"
    except FileNotFoundError:
        return "error", f"{command[0]} is not installed"
    if test.startswith("eqy:"):
        return ("equivalent", "") if code == 0 else ("unproved", f"eqy exit {code}, see {log}")
    status = folder / "build" / "mutant-test.status"
    words = status.read_text().split(None, 1) if status.is_file() else []
    return (words[0], "".join(words[1:]).strip()) if words else ("error", f"no result, see {log}")

def selected(args):
    """Returns the rows to run and the ids of every waived row of the table."""
    rows = read_table()
    if not ENABLED.is_file():
        fail(f"{ENABLED} is missing")
    enabled = {line.partition("#")[0].strip() for line in ENABLED.read_text().splitlines()} - {""}
    for unit in sorted(enabled - {path.name for path in RTL.iterdir() if path.is_dir()}):
        fail(f"{ENABLED} names {unit}, which has no folder in rtl/")
    waived_rows = [row["id"] for row in rows if row["test"] == "waived"]
    rows = [row for row in rows if row["unit"] in enabled and row["id"] in (args.only or [row["id"]])]
    return rows, waived_rows

def simulated_tests(rows):
    return sorted({row["test"] for row in rows} - {"", "waived"}
                  - {row["test"] for row in rows if row["test"].startswith("eqy:")})

def list_tests(args):
    print(" ".join(simulated_tests(selected(args)[0])))
    return 0

def run(args):
    # The limit holds for the whole table, whatever is selected to run.
    rows, waived_rows = selected(args)

    # The copies build in their own build/, so no build folder is linked in.
    root, here, build = Path(args.build_dir) / "mutants", Path.cwd().resolve(), Path(args.build_dir).resolve()
    skipped = {"rtl", ".git", "build"}
    if build.is_relative_to(here) and build != here:
        skipped.add(build.relative_to(here).parts[0])
    root.mkdir(parents=True, exist_ok=True)

    # A worker that raises (a full disk, say) leaves an error with its reason
    # in place of a traceback, and the run goes on with the other rows.
    def guarded(work):
        def call(item):
            try:
                return work(item)
            except Exception as error:
                return "error", f"{type(error).__name__}: {error}"
        return call

    # make test runs each test on the same design, so its verdict is taken
    # when make has left one (--baseline-dir) and the test runs here only
    # without it.
    def baseline(test):
        if args.baseline_dir:
            status = Path(args.baseline_dir) / f"{test}.{args.baseline_simulator}.status"
            words = status.read_text().split(None, 1) if status.is_file() else []
            if words:
                return words[0], "".join(words[1:]).strip()
        make_tree(root / f"base-{test}", skipped)
        return judge(root / f"base-{test}", test, "", args)

    def mutant(row):
        test = row["test"]
        if test in ("", "waived"):
            return ("waived", "") if test else ("error", "no test named")
        if not test.startswith("eqy:") and base[test][0] != "pass":
            return "error", f"{test} does not pass on the design ({' '.join(base[test])})"
        if row["new_text"] == row["old_text"]:
            return "error", "new text equals old text"
        make_tree(root / row["id"], skipped)
        problem = apply_mutant(root / row["id"], row)
        return ("error", problem) if problem else judge(root / row["id"], test, row["file"], args)

    # Each test must pass on the design before it can kill a mutant.
    tests = simulated_tests(rows)
    # The proofs take a minute each and need no baseline, so they start first
    # and do not leave one of them running alone at the end.
    proofs = [row for row in rows if row["test"].startswith("eqy:")]
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        early = {row["id"]: pool.submit(guarded(mutant), row) for row in proofs}
        base = dict(zip(tests, pool.map(guarded(baseline), tests)))
        later = {row["id"]: pool.submit(guarded(mutant), row) for row in rows if row["id"] not in early}
        results = [(early.get(row["id"]) or later[row["id"]]).result() for row in rows]

    labels = {"fail": "killed", "equivalent": "equal", "waived": "waived", "pass": "survived"}
    lines = [f"{labels.get(word, 'error'):<9} {row['id']}  {row['test']:<20} {row['file']}:{row['line']}"
             + ("" if word in labels else f"  {word}: {detail}")
             for row, (word, detail) in zip(rows, results)]
    killed = sum(word in ("fail", "equivalent") for word, _ in results)
    waived = sum(word == "waived" for word, _ in results)
    failed = len(rows) - killed - waived
    if not rows:
        failed += 1
        lines.append(f"error     no mutant rows for the units in {ENABLED}")
    if len(waived_rows) > MAX_WAIVED:
        failed += 1
        lines.append(f"error     {len(waived_rows)} rows waived ({' '.join(waived_rows)}), "
                     f"at most {MAX_WAIVED} allowed")
    lines.append(f"{killed} passed, {failed} failed, {waived} waived")
    print("\n".join(lines))
    try:
        (root / "summary.txt").write_text("\n".join(lines) + "\n")
    except OSError as error:
        print(f"error     summary not written: {error}")
        return 1
    return 1 if failed else 0

def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("step", choices=["draw", "run", "tests"])
    parser.add_argument("units", nargs="*", help="draw: unit folders under rtl/")
    parser.add_argument("--count", type=int, default=30, help="draw: rows to add")
    parser.add_argument("--test", action="append", default=[], metavar="UNIT=TEST")
    parser.add_argument("--seed", default="pagosa-mutants")
    parser.add_argument("--changed", metavar="REV",
                        help="draw: only lines added or changed since this git revision")
    parser.add_argument("--build-dir", default="build")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=float, default=1800, help="seconds a test or proof may take")
    parser.add_argument("--proof-jobs", type=int, default=1, help="partitions of an eqy proof at once")
    parser.add_argument("--only", nargs="*", metavar="ID", help="run: these rows alone")
    parser.add_argument("--baseline-dir", metavar="DIR",
                        help="run: take each test's verdict on the design from DIR/TEST.SIM.status")
    parser.add_argument("--baseline-simulator", default="poppy", metavar="SIM")
    args = parser.parse_intermixed_args()
    if not Path("Makefile").is_file() or not RTL.is_dir():
        fail("run mutants.py from the repository root")
    return {"draw": draw, "run": run, "tests": list_tests}[args.step](args)

if __name__ == "__main__":
    sys.exit(main())
