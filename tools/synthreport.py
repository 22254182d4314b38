#!/usr/bin/env python3
# =============================================================================
# synthreport.py  Figures and verdict of one synthesis run
# =============================================================================

import argparse
import re
import sys
from pathlib import Path

ERROR_LINE = re.compile(r"^(?:ERROR|Error)\b")
SDC_WARNING = re.compile(r"^Warning: \[SDC-\d+\]")
RESULT_LINE = re.compile(
    r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
    r"the clock of ([\d.]+) ns is (met with ([\d.]+) ns to spare|missed by ([\d.]+) ns)")
LOOSE_LINE = re.compile(r"\[FLOW-041\].*would have some ([\d.]+) ns to spare")
RESULT_KEYS = ("cells", "registers", "area", "worst slack", "total negative slack",
               "cpu", "peak memory")
ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+)(?:, from (\S+))?")
STARTPOINT = re.compile(r"^Startpoint (\S+),")
PATH_ROW = re.compile(r"^\s+-?[\d.]+\s+-?[\d.]+\s+[v^]\s+\d+\s+\S+\s+\S+\s+(\S+)/(\S+) -> \S+ \((\S+)\)")
ESTIMATE_PATH = re.compile(
    r"^Path from (\S+) to (\S+): starts at .*, slack (-?[\d.]+)$")
ESTIMATE_ROW = re.compile(r"^\s+-?[\d.]+\s+[\d.]+\s+[\d.]+\s+\d+\s+(\S+) \(")
REPEATER = re.compile(r"^\w*_(?:inv|buf)_\d+$")


class Problem(Exception):
    pass


def unit_of(name):
    """The kept module instance that holds a cell, pin or register."""
    match = re.match(r"([A-Za-z_]\w*)[/.]", name.lstrip("\\"))
    return match.group(1) if match else "top"


def read_units(path):
    """Cells, flops, macros and area of each unit, as synthesis counted them."""
    units = {}
    for line in Path(path).read_text().splitlines():
        fields = line.split("\t")
        if len(fields) != 5:
            raise Problem(f"{path}: unparsed line {line!r}")
        units[fields[0]] = {"cells": int(fields[1]), "flops": int(fields[2]),
                            "macros": int(fields[3]), "area": float(fields[4])}
    if not units:
        raise Problem(f"{path}: no units")
    return units


def read_log(path):
    text = Path(path).read_text(errors="replace")
    errors = [line for line in text.splitlines() if ERROR_LINE.match(line)]
    if errors:
        raise Problem(f"{path}: {errors[0]}")
    # A constraint that cannot be applied is only a warning to the tool.
    constraints = [line for line in text.splitlines() if SDC_WARNING.match(line)]
    if constraints:
        raise Problem(f"{path}: {constraints[0]}")
    result = RESULT_LINE.search(text)
    if not result:
        raise Problem(f"{path}: no FLOW-040 result line")
    slack = float(result.group(6)) if result.group(6) else -float(result.group(7))
    loose = LOOSE_LINE.search(text)
    return {
        "cells": int(result.group(1)),
        "registers": int(result.group(2)),
        "area": float(result.group(3)),
        "period": result.group(4),
        "slack": slack,
        "speed_spare": float(loose.group(1)) if loose else None,
    }


def read_results(path):
    values = {}
    for line in Path(path).read_text(errors="replace").splitlines():
        for key in RESULT_KEYS:
            if line.startswith(key + " "):
                values[key] = line[len(key) + 1:].strip()
    missing = [key for key in RESULT_KEYS if key not in values]
    if missing:
        raise Problem(f"{path}: no line for {', '.join(missing)}")
    for key in ("cells", "area", "worst slack", "total negative slack"):
        if not re.fullmatch(r"-?[\d.]+", values[key]):
            raise Problem(f"{path}: {key} is {values[key]!r}, not a number")
    return values


def read_paths(path):
    """Full paths of report_checks: ends, slack, units and logic depth."""
    paths = []
    current = None
    for line in Path(path).read_text(errors="replace").splitlines():
        endpoint = ENDPOINT.match(line)
        if endpoint:
            current = {"end": endpoint.group(1), "slack": float(endpoint.group(2)),
                       "start": None, "depth": 0, "repeaters": 0, "macros": []}
            paths.append(current)
            continue
        startpoint = STARTPOINT.match(line)
        if startpoint and current:
            current["start"] = startpoint.group(1)
            continue
        row = PATH_ROW.match(line)
        if row and current:
            pin, cell = row.group(2), row.group(3)
            if cell.startswith("RM_"):
                current["macros"].append(cell)
            elif pin not in ("CLK", "CK"):
                current["depth"] += 1
                if REPEATER.match(cell):
                    current["repeaters"] += 1
    if not paths or any(p["start"] is None for p in paths):
        raise Problem(f"{path}: no timed path, or a path without a start point")
    return paths


def read_endpoints(path):
    """Worst slack of each unit over all timed end points."""
    worst = {}
    count = 0
    for line in Path(path).read_text(errors="replace").splitlines():
        endpoint = ENDPOINT.match(line)
        if not endpoint:
            continue
        count += 1
        end, slack, start = endpoint.group(1), float(endpoint.group(2)), endpoint.group(3)
        unit = unit_of(end)
        if unit not in worst or slack < worst[unit][0]:
            worst[unit] = (slack, start or "-", end)
    if count == 0:
        raise Problem(f"{path}: no end points")
    return worst, count


def read_estimate(path):
    paths = []
    current = None
    for line in Path(path).read_text(errors="replace").splitlines():
        match = ESTIMATE_PATH.match(line)
        if match:
            current = {"start": match.group(1), "end": match.group(2),
                       "slack": float(match.group(3)), "rows": 0, "depth": 0}
            paths.append(current)
            continue
        # The first row is the launching register, macro or port driver.
        if ESTIMATE_ROW.match(line) and current:
            current["rows"] += 1
            current["depth"] = current["rows"] - 1
    if not paths:
        raise Problem(f"{path}: no paths")
    return paths


def path_units(start, end):
    """The units that a path leaves and enters; a name without a pin is a port."""
    first = unit_of(start) if "/" in start else "port"
    last = unit_of(end) if "/" in end else "port"
    return first if first == last else f"{first} > {last}"


def table(header, rows, right=()):
    """Rows in columns, the columns named in right aligned to the right."""
    widths = [max(len(str(row[i])) for row in [header] + rows) for i in range(len(header))]
    lines = []
    for row in [header] + rows:
        cells = [str(value).rjust(width) if index in right else str(value).ljust(width)
                 for index, (value, width) in enumerate(zip(row, widths))]
        lines.append("  ".join(cells).rstrip())
    return lines


def report(args):
    folder = Path(args.dir)
    lines = [f"Synthesis of {args.name}", ""]
    try:
        estimate = read_log(folder / "synth.log")
        results = read_results(folder / "results.rpt")
        paths = read_paths(folder / "paths.rpt")
        worst_by_unit, endpoint_count = read_endpoints(folder / "endpoints.rpt")
        estimate_paths = read_estimate(folder / "estimate.rpt")
        units = read_units(folder / "units.tsv")
        runtime = (folder / "runtime.txt").read_text().strip()
    except (OSError, Problem) as error:
        print(f"synth {args.name}: FAILED, {error}")
        return 1

    # The count by unit against the tool's own totals
    total_area = sum(unit["area"] for unit in units.values())
    total_cells = sum(unit["cells"] for unit in units.values())
    problems = []
    if total_cells != int(results["cells"]):
        problems.append(f"units hold {total_cells} cells, results report {results['cells']}")
    if abs(total_area - float(results["area"])) > 1e-4 * float(results["area"]):
        problems.append(f"units' area {total_area:.1f}, results report {results['area']}")

    # Timing
    lines.append("Timing")
    lines += table(["Figure", "Value"], [
        ["Clock period (ns)", estimate["period"]],
        ["Setup slack, layout estimate (ns), the gate", f"{estimate['slack']:.2f}"],
        ["Setup slack, ideal clocks before repair (ns)", f"{float(results['worst slack']):.3f}"],
        ["Total negative slack, ideal clocks (ns)",
         f"{float(results['total negative slack']):.3f}"],
        ["Spare time of a build for speed (ns)",
         "-" if estimate["speed_spare"] is None else f"{estimate['speed_spare']:.2f}"],
        ["Timed end points", endpoint_count],
        ["Run time, wall (s)", runtime],
        ["CPU time, peak memory", f"{results['cpu']}, {results['peak memory']}"],
    ], right={1})

    lines += ["", "Latest paths by the layout estimate"]
    lines += table(["Slack", "Depth", "Units", "Start", "End"], [
        [f"{p['slack']:.3f}", p["depth"], path_units(p["start"], p["end"]), p["start"], p["end"]]
        for p in sorted(estimate_paths, key=lambda p: p["slack"])], right={0, 1})

    lines += ["", f"{len(paths)} worst end points, ideal clocks before repair"]
    lines += table(["Slack", "Depth", "Inv/buf", "Units", "Start", "End"], [
        [f"{p['slack']:.3f}", p["depth"] if not p["macros"] else f"{p['depth']}+macro",
         p["repeaters"], path_units(p["start"], p["end"]), p["start"], p["end"]]
        for p in paths], right={0, 1, 2})

    lines += ["", "Worst end point of each unit, ideal clocks before repair"]
    lines += table(["Unit", "Slack", "Start", "End"], [
        [unit, f"{slack:.3f}", start, end]
        for unit, (slack, start, end) in sorted(worst_by_unit.items(), key=lambda i: i[1][0])],
        right={1})

    lines += ["", "Area and counts by unit"]
    rows = []
    for name in sorted(units, key=lambda n: -units[n]["area"]):
        unit = units[name]
        rows.append([name, unit["cells"], unit["flops"], unit["macros"],
                     f"{unit['area']:.0f}", f"{100 * unit['area'] / total_area:.1f}"])
    rows.append(["total", total_cells, sum(u["flops"] for u in units.values()),
                 sum(u["macros"] for u in units.values()), f"{total_area:.0f}", "100.0"])
    lines += table(["Unit", "Cells", "Flops", "Macros", "Area (um2)", "Share (%)"], rows,
                   right={1, 2, 3, 4, 5})

    # Verdict
    if estimate["slack"] < 0:
        problems.append(f"setup slack {estimate['slack']:.2f} ns is negative")
    lines.append("")
    if problems:
        lines += [f"FAILED: {problem}" for problem in problems]
    else:
        lines.append(f"PASS synth {args.name}")
    Path(args.summary).write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if problems else 0


def main():
    parser = argparse.ArgumentParser(prog="synthreport.py")
    parser.add_argument("--name", required=True)
    parser.add_argument("--dir", required=True)
    parser.add_argument("--summary", required=True)
    return report(parser.parse_args())


if __name__ == "__main__":
    sys.exit(main())
