#!/usr/bin/env python3
# =============================================================================
# coverage.py  Merges and judges the Verilator coverage of every run
# =============================================================================
"""Merges the coverage data of the Verilator runs and judges it.

  coverage.py --dir DIR --tests 'NAME ...' --exclusions FILE
              [--summary FILE] [--missed FILE]

Run from the repository root. Every test must have left DIR/<test>.coverage.dat.
Line and branch coverage counts the RTL under rtl/ without the bound
checkers. Lines come from the line points (their own line and the lines of
their block), branches from every arm point: if, else, elsif, case items and
both sides of each conditional operator, the arms without code included.
Every instance and every run adds to one count per source position.

Fails when a data file is missing, empty or holds a line it cannot parse,
when an exclusion is malformed or matches nothing, when the total of lines or
of branches is under the limit, and when no user cover point named cp_* is
found or one of them was never hit.
"""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

LIMIT = 90.0
UNITS = ["ingest", "blockscan", "refstore", "enc", "dec", "mode", "bcode",
         "link", "wstore", "seq", "mon", "common", "top"]
HEADER = "# SystemC::Coverage-3"
RECORD = re.compile(r"^C '([^']*)' (\d+)$")
CHECKER = re.compile(r"^rtl/[^/]+/[^/]+_assert\.sv$")
ARMS = {"if", "else", "elsif", "case", "default", "cond_then", "cond_else"}
PREFIX = "cp_"


class Broken(Exception):
    pass


def fields(key):
    pairs = {}
    for item in key.split("\x01")[1:]:
        name, sep, value = item.partition("\x02")
        if not sep:
            raise Broken(f"field without value {item!r}")
        pairs[name] = value
    return pairs


def expand(spans):
    lines = set()
    for span in filter(None, spans.split(",")):
        first, _, last = span.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def source(path):
    path = path.replace("\\", "/")
    root = str(Path.cwd()) + "/"
    return path[len(root):] if path.startswith(root) else path


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


class Coverage:
    def __init__(self):
        self.lines = defaultdict(int)     # (file, line) -> hits
        self.branches = defaultdict(int)  # (file, line, column, arm) -> hits
        self.points = {}                  # cover point -> [hits, bins hit, bins]
        self.bins = defaultdict(int)      # (cover point, bin) -> hits

    def add(self, key, count):
        item = fields(key)
        kind = item.get("t", "")
        if kind in ("line", "branch"):
            path = source(item["f"])
            if not path.startswith("rtl/") or CHECKER.match(path):
                return
            line = int(item["l"])
            if kind == "line":
                for number in {line} | expand(item.get("S", "")):
                    self.lines[path, number] += count
            if kind == "branch" or item.get("o") in ARMS:
                self.branches[path, line, int(item.get("n", 0)), item.get("o", "")] += count
        elif kind == "covergroup":
            if item.get("bin_type") in ("illegal", "ignore"):
                return
            hier, name = item["h"], item["bin"]
            point = hier[:-len(name) - 1] if hier.endswith("." + name) else hier
            self.bins[point, name] += count
        elif kind == "user":
            label = item.get("o", "")
            # A parameterized module is named with its parameters, so
            # the builds' copies of one cover property are summed.
            module = item.get("page", "").partition("/")[2].partition("__")[0]
            self.bins[f"{module}.{label}", ""] += count
        elif kind not in ("toggle", "expr"):
            raise Broken(f"unknown point type {kind!r}")

    def read(self, path):
        text = path.read_text(errors="replace").splitlines()
        if not text:
            raise Broken("empty file")
        if text[0].strip() != HEADER:
            raise Broken(f"line 1: not {HEADER}")
        records = 0
        for number, line in enumerate(text[1:], 2):
            match = RECORD.match(line)
            if not match:
                raise Broken(f"line {number}: cannot parse {line[:80]!r}")
            try:
                self.add(match.group(1), int(match.group(2)))
            except (Broken, KeyError, ValueError) as error:
                raise Broken(f"line {number}: {error}")
            records += 1
        if not records:
            raise Broken("no coverage records")


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
# One exclusion a line: file, line or range of lines, what (line, an arm name
# or all) and the reason.
SPAN = re.compile(r"^(\d+)(?:-(\d+))?$")


def read_exclusions(path):
    rules, problems = [], []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        words = text.split(None, 3)
        span = SPAN.match(words[1]) if len(words) > 1 else None
        if (len(words) < 4 or not span or words[2] not in {"line", "all"} | ARMS
                or CHECKER.match(words[0])):
            problems.append(f"{path}:{number}: expected 'file line what reason', "
                            f"what being line, all or one of {' '.join(sorted(ARMS))}")
            continue
        first = int(span.group(1))
        last = int(span.group(2) or first)
        rules.append((words[0], range(first, last + 1), words[2], number))
    return rules, problems


def apply_exclusions(coverage, rules, path):
    problems, excluded = [], {"line": 0, "branch": 0}
    files = {key[0] for key in coverage.lines} | {key[0] for key in coverage.branches}
    for file, lines, what, number in rules:
        found = []
        if what in ("line", "all"):
            found += [("line", key) for key in coverage.lines
                      if key[0] == file and key[1] in lines]
        if what != "line":
            found += [("branch", key) for key in coverage.branches
                      if key[0] == file and key[1] in lines and what in ("all", key[3])]
        if not found:
            problems.append(f"{path}:{number}: matches no {what} point at "
                            f"{file}:{lines.start}")
        for kind, key in found:
            (coverage.lines if kind == "line" else coverage.branches).pop(key)
            excluded[kind] += 1
    left = {key[0] for key in coverage.lines} | {key[0] for key in coverage.branches}
    problems += [f"{path}: excludes all of {file}" for file in sorted(files - left)]
    return excluded, problems


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def tally(table):
    counts = defaultdict(lambda: [0, 0])
    for key, hits in table.items():
        counts[unit_of(key[0])][1] += 1
        counts[unit_of(key[0])][0] += hits > 0
    return counts


def report(coverage, excluded, runs):
    out, low = [], []
    lines, branches = tally(coverage.lines), tally(coverage.branches)
    units = UNITS + sorted((set(lines) | set(branches)) - set(UNITS))
    out.append(f"Line and branch coverage of rtl/ over {runs} Verilator runs\n")
    out.append(f"{'Unit':<10} {'Lines':>15} {'%':>6} {'Branches':>15} {'%':>6}")
    for unit in units + ["total"]:
        if unit == "total":
            line = [sum(v[0] for v in lines.values()), sum(v[1] for v in lines.values())]
            branch = [sum(v[0] for v in branches.values()), sum(v[1] for v in branches.values())]
        else:
            line, branch = lines.get(unit, [0, 0]), branches.get(unit, [0, 0])
        line_pct, branch_pct = percent(*line), percent(*branch)
        out.append(f"{unit:<10} {line[0]:>7}/{line[1]:<7} {line_pct:6.1f} "
                   f"{branch[0]:>7}/{branch[1]:<7} {branch_pct:6.1f}")
        if unit != "total" and line[1] + branch[1] and min(line_pct, branch_pct) < LIMIT:
            low.append(unit)
    out.append(f"\nExcluded: {excluded['line']} lines, {excluded['branch']} branches")
    out.append(f"Units under {LIMIT:g} %: {' '.join(low) or 'none'}")
    return out, percent(*line), percent(*branch)


def cover_points(coverage):
    points = defaultdict(lambda: [0, 0, 0])
    for (point, name), hits in coverage.bins.items():
        if not any(part.startswith(PREFIX) for part in point.split(".")):
            continue
        points[point][0] += hits
        points[point][1] += hits > 0
        points[point][2] += 1
    out = [f"\nCover points {PREFIX}*: {len(points)}"]
    for point in sorted(points):
        hits, hit_bins, bins = points[point]
        out.append(f"{point:<60} {hits:>10}  bins {hit_bins}/{bins}")
    never = [point for point in sorted(points) if points[point][0] == 0]
    return out, points, never


def missed(coverage):
    out = []
    for (file, line), hits in sorted(coverage.lines.items()):
        if not hits:
            out.append(f"{file}:{line}: line")
    for (file, line, column, arm), hits in sorted(coverage.branches.items()):
        if not hits:
            out.append(f"{file}:{line}:{column}: {arm}")
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--dir", required=True)
    parser.add_argument("--tests", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--summary")
    parser.add_argument("--missed")
    args = parser.parse_args()

    coverage, problems = Coverage(), []
    tests = args.tests.split()
    for test in tests:
        path = Path(args.dir) / f"{test}.coverage.dat"
        if not path.is_file():
            problems.append(f"{path}: missing")
            continue
        try:
            coverage.read(path)
        except Broken as error:
            problems.append(f"{path}: {error}")
    if not tests:
        problems.append("no tests named")

    rules, bad_rules = read_exclusions(args.exclusions)
    excluded, stale = apply_exclusions(coverage, rules, args.exclusions)
    problems += bad_rules + stale

    out, line_pct, branch_pct = report(coverage, excluded, len(tests))
    point_lines, points, never = cover_points(coverage)
    out += point_lines
    if line_pct < LIMIT:
        problems.append(f"line coverage {line_pct:.1f} % is under {LIMIT:g} %")
    if branch_pct < LIMIT:
        problems.append(f"branch coverage {branch_pct:.1f} % is under {LIMIT:g} %")
    if not points:
        problems.append(f"no user cover point named {PREFIX}* was found")
    problems += [f"cover point {point} was never hit" for point in never]

    out.append("")
    out += [f"FAIL {problem}" for problem in problems] or ["PASS coverage"]
    text = "\n".join(out) + "\n"
    print(text, end="")
    if args.summary:
        Path(args.summary).write_text(text)
    if args.missed:
        Path(args.missed).write_text("\n".join(missed(coverage)) + "\n")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
