#!/usr/bin/env python3
# =============================================================================
# tmrcheck.py  Counts the flops of every triplicated register bit
# =============================================================================

import argparse
import json
import re
import sys
from collections import defaultdict
from pathlib import Path

INSTANCE = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($")
COPY_NAME = re.compile(r"^(.*)\.g_tmr\.copy([012])_q(?:\[(\d+)\])?$")
COPIES = 3


class Problem(Exception):
    pass


# -----------------------------------------------------------------------------
# Elaborated design
# -----------------------------------------------------------------------------
def parameter_value(text):
    """An integer from a parameter value as the elaborator prints it."""
    match = re.fullmatch(r"(?:\d+'s?[dD])?(\d+)", text.strip())
    if not match:
        raise Problem(f"cannot read the parameter value {text!r}")
    return int(match.group(1))


def find_registers(elab, module):
    """Instances of module in the elaborated design: (path, WIDTH, triplicated)."""
    design = json.loads(Path(elab).read_text())

    # The elaborator writes each distinct body once and names it by address later.
    bodies = {}

    def collect(node):
        if isinstance(node, dict):
            if node.get("kind") == "InstanceBody":
                bodies[str(node["addr"])] = node
            for value in node.values():
                collect(value)
        elif isinstance(node, list):
            for value in node:
                collect(value)

    collect(design)

    def body_of(instance):
        body = instance["body"]
        if isinstance(body, dict):
            return body
        address = str(body).split()[0]
        if address not in bodies:
            raise Problem(f"instance {instance['name']}: body {body} not found")
        return bodies[address]

    found = []

    def walk(node, path):
        kind = node.get("kind")
        if kind == "Instance":
            body = body_of(node)
            here = path + [node["name"]]
            if str(body.get("definition", "")).split()[-1] == module:
                width, triplicated = None, False
                for member in body.get("members", []):
                    if member.get("kind") == "Parameter" and member.get("name") == "WIDTH":
                        width = parameter_value(member["value"])
                    if member.get("kind") == "GenerateBlock" and member.get("name") == "g_tmr":
                        triplicated = not member.get("isUninstantiated", False)
                if width is None:
                    raise Problem(f"{'.'.join(here)}: no WIDTH parameter")
                found.append((".".join(here[1:]), width, triplicated))
                return
            for member in body.get("members", []):
                walk(member, here)
        elif kind == "GenerateBlock":
            if not node.get("isUninstantiated", False):
                for member in node.get("members", []):
                    walk(member, path + [node["name"]] if node["name"] else path)
        elif kind == "GenerateBlockArray":
            variable = str(node.get("loopVariable", "")).split()[-1]
            for member in node.get("members", []):
                if member.get("kind") != "GenerateBlock":
                    continue
                index = None
                for item in member.get("members", []):
                    if item.get("kind") == "Parameter" and item.get("name") == variable:
                        index = parameter_value(item["value"])
                if index is None:
                    raise Problem(f"{'.'.join(path)}.{node['name']}: no loop index")
                block = dict(member, name=f"{node['name']}[{index}]")
                walk(block, path)
        elif kind == "InstanceArray":
            raise Problem(f"{'.'.join(path)}.{node['name']}: instance arrays are not handled")

    tops = [m for m in design["design"]["members"] if m.get("kind") == "Instance"]
    if len(tops) != 1:
        raise Problem(f"{elab}: expected one top instance, found {len(tops)}")
    walk(tops[0], [])
    return found


# -----------------------------------------------------------------------------
# Netlist and register record
# -----------------------------------------------------------------------------
def flop_cells(libraries):
    names = set()
    for path in libraries:
        text = Path(path).read_text(errors="replace")
        starts = list(re.finditer(r"\bcell\s*\(\s*\"?([\w$]+)\"?\s*\)\s*\{", text))
        for index, match in enumerate(starts):
            end = starts[index + 1].start() if index + 1 < len(starts) else len(text)
            if re.search(r"\b(?:ff|ff_bank)\s*\(", text[match.end():end]):
                names.add(match.group(1))
    if not names:
        raise Problem("no flip-flop cells in the libraries")
    return names


def netlist_copies(path, flops):
    """Copy flops of the netlist by (register path, bit), with their copy numbers."""
    copies = defaultdict(list)
    flop_count = 0
    with open(path, errors="replace") as netlist:
        for line in netlist:
            match = INSTANCE.match(line)
            if not match or match.group(1) not in flops:
                continue
            flop_count += 1
            # The tag after the last $_ names the kind of register, not the bit.
            name = match.group(2).lstrip("\\")
            name = name[:name.rfind("$_")] if "$_" in name else name
            copy = COPY_NAME.match(name)
            if copy:
                register, number, bit = copy.groups()
                copies[(register, int(bit or 0))].append(int(number))
    if flop_count == 0:
        raise Problem(f"{path}: no flip-flops found")
    return copies


def read_record(path):
    fates = {}
    for line in Path(path).read_text(errors="replace").splitlines():
        if line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) < 6:
            raise Problem(f"{path}: unparsed line {line!r}")
        fates[fields[0].replace("/", ".")] = (fields[1], fields[5])
    return fates


# -----------------------------------------------------------------------------
# Check
# -----------------------------------------------------------------------------
def check(args):
    try:
        registers = find_registers(args.elab, args.module)
        flops = flop_cells(args.lib)
        copies = netlist_copies(args.netlist, flops)
        fates = read_record(args.record) if args.record else {}
    except (OSError, ValueError, KeyError, Problem) as error:
        print(f"tmr {args.name}: FAILED, {error}")
        return 1

    triplicated = [r for r in registers if r[2]]
    bits = sum(width for _, width, _ in triplicated)
    lines = [f"Triplicated registers of {args.name}", ""]

    if args.rad_hard:
        if not triplicated:
            print(f"tmr {args.name}: FAILED, no triplicated {args.module} in a RAD_HARD=1 build")
            return 1
    elif triplicated:
        print(f"tmr {args.name}: FAILED, {len(triplicated)} triplicated registers in a RAD_HARD=0 build")
        return 1

    # Each protected bit must hold three distinct copy flops.
    short = []
    by_unit = defaultdict(lambda: [0, 0, 0])
    expected = set()
    for path, width, _ in triplicated:
        unit = path.split(".")[0]
        by_unit[unit][0] += 1
        by_unit[unit][1] += width
        for bit in range(width):
            expected.add((path, bit))
            found = sorted(set(copies.get((path, bit), [])))
            by_unit[unit][2] += len(copies.get((path, bit), []))
            if found != [0, 1, 2]:
                short.append((path, bit, found))
    stray = sorted(key for key in copies if key not in expected)
    found_total = sum(len(copies[key]) for key in copies if key in expected)

    rows = [[unit, count, width, COPIES * width, flops_found]
            for unit, (count, width, flops_found) in sorted(by_unit.items())]
    rows.append(["total", len(triplicated), bits, COPIES * bits, found_total])
    header = ["Unit", "Registers", "Bits", "Flops expected", "Flops found"]
    widths = [max(len(str(row[i])) for row in [header] + rows) for i in range(len(header))]
    for row in [header] + rows:
        lines.append("  ".join(str(value).ljust(width) if index == 0 else str(value).rjust(width)
                               for index, (value, width) in enumerate(zip(row, widths))))
    lines.append("")
    lines.append(f"{len(registers)} instances of {args.module}, {len(triplicated)} triplicated")

    for path, bit, found in short[:args.show]:
        missing = [n for n in range(COPIES) if n not in found]
        notes = []
        for number in missing:
            source = f"{path}.g_tmr.copy{number}_q[{bit}]"
            fate = fates.get(source) or fates.get(f"{path}.g_tmr.copy{number}_q")
            notes.append(f"copy{number} {fate[0]} ({fate[1]})" if fate else f"copy{number} absent")
        lines.append(f"  {path} bit {bit}: {len(found)} copies; " + "; ".join(notes))
    if len(short) > args.show:
        lines.append(f"  and {len(short) - args.show} more bits")
    if stray:
        lines.append(f"{len(stray)} copy flops match no elaborated register, such as "
                     f"{stray[0][0]} bit {stray[0][1]}")

    lines.append("")
    failed = bool(short) or bool(stray)
    if short:
        lines.append(f"FAILED: {len(short)} of {bits} protected bits have fewer than {COPIES} flops")
    elif stray:
        lines.append("FAILED: the netlist and the elaborated design disagree on the copies")
    elif args.rad_hard:
        lines.append(f"PASS tmr {args.name}: {bits} bits, {COPIES * bits} copy flops")
    else:
        lines.append(f"PASS tmr {args.name}: no triplicated registers in this build")
    if args.summary:
        Path(args.summary).write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(prog="tmrcheck.py")
    parser.add_argument("--name", required=True)
    parser.add_argument("--elab", required=True, help="elaborated design as AST JSON")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--lib", action="append", required=True)
    parser.add_argument("--record", help="register record of the synthesis")
    parser.add_argument("--module", default="pag_tmr_reg")
    parser.add_argument("--rad-hard", type=int, choices=(0, 1), required=True)
    parser.add_argument("--show", type=int, default=20)
    parser.add_argument("--summary")
    return check(parser.parse_args())


if __name__ == "__main__":
    sys.exit(main())
