#!/usr/bin/env python3
# =============================================================================
# report.py  Figures and verdict of each unit's layout
# =============================================================================

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
CHECKS = ("setup", "hold")
SLACK = re.compile(r"^slack (\w+) (\w+) worst (-?[\d.]+(?:e-?\d+)?) total (-?[\d.]+(?:e-?\d+)?)$")
UNROUTED = re.compile(r"^unrouted nets (\d+)$")


class Problem(Exception):
    pass


def metric(metrics, key, path):
    if key not in metrics:
        raise Problem(f"{path}: no {key}")
    return float(metrics[key])


def read_unit(folder, unit):
    base = f"ihp-sg13g2/{unit}/base"
    flow = folder / unit / "flow"
    figures = {}

    path = flow / "logs" / base / "6_report.json"
    metrics = json.loads(path.read_text())
    figures["cells"] = int(metric(metrics, "finish__design__instance__count__stdcell", path)
                           + metric(metrics, "finish__design__instance__count__macros", path))
    figures["macros"] = int(metric(metrics, "finish__design__instance__count__macros", path))
    figures["area"] = (metric(metrics, "finish__design__instance__area__stdcell", path)
                       + metric(metrics, "finish__design__instance__area__macros", path))
    figures["die"] = metric(metrics, "finish__design__die__area", path)
    figures["utilization"] = 100 * metric(metrics, "finish__design__instance__utilization", path)

    path = flow / "logs" / base / "5_2_route.json"
    figures["drc"] = int(metric(json.loads(path.read_text()), "detailedroute__route__drc_errors", path))

    path = flow / "reports" / base / "6_signoff.rpt"
    for line in path.read_text().splitlines():
        slack = SLACK.match(line)
        unrouted = UNROUTED.match(line)
        if slack:
            corner, check, worst, total = slack.groups()
            figures[(corner, check)] = (float(worst), float(total))
        elif unrouted:
            figures["unrouted"] = int(unrouted.group(1))
        else:
            raise Problem(f"{path}: unparsed line {line!r}")
    missing = [f"{c} {k}" for c in CORNERS for k in CHECKS if (c, k) not in figures]
    if "unrouted" not in figures:
        missing.append("unrouted nets")
    if missing:
        raise Problem(f"{path}: no {', '.join(missing)}")

    path = flow / "runtime.txt"
    figures["minutes"] = float(path.read_text()) / 60
    return figures


def main():
    parser = argparse.ArgumentParser(prog="report.py")
    parser.add_argument("--dir", required=True, help="folder of the unit layouts")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    header = ["Unit", "Cells", "Macros", "Area um2", "Die um2", "Util %"]
    header += [f"{c} {k} WNS/TNS" for c in CORNERS for k in CHECKS]
    header += ["DRC", "Unrouted", "Min", "Verdict"]
    rows = []
    failed = 0
    for unit in args.units:
        try:
            figures = read_unit(Path(args.dir), unit)
        except (OSError, ValueError, Problem) as error:
            rows.append([unit] + ["-"] * (len(header) - 2) + ["FAILED"])
            print(f"pnr {unit}: FAILED, {error}")
            failed += 1
            continue
        slacks = [figures[(c, k)] for c in CORNERS for k in CHECKS]
        passed = (figures["drc"] == 0 and figures["unrouted"] == 0
                  and all(worst >= 0 for worst, _ in slacks))
        failed += not passed
        rows.append([unit, figures["cells"], figures["macros"], f"{figures['area']:.0f}",
                     f"{figures['die']:.0f}", f"{figures['utilization']:.1f}"]
                    + [f"{worst:.3f}/{total:.3f}" for worst, total in slacks]
                    + [figures["drc"], figures["unrouted"], f"{figures['minutes']:.1f}",
                       "pass" if passed else "FAILED"])

    widths = [max(len(str(row[i])) for row in [header] + rows) for i in range(len(header))]
    for row in [header] + rows:
        print("  ".join(str(value).ljust(width) if index == 0 else str(value).rjust(width)
                        for index, (value, width) in enumerate(zip(row, widths))))
    print(f"\n{len(args.units) - failed} of {len(args.units)} units pass layout")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
