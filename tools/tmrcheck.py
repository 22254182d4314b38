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

# Synthesis puts every pin on a line of its own. Layout writes the first pin
# on the instance line and closes the cell on the last pin's line.
INSTANCE = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\((.*)$")
PIN = re.compile(r"^\s*\.([\w$]+)\(\s*(.*?)\s*\)\s*(?:,|\);)?\s*$")
COPY_NAME = re.compile(r"^(.*)\.g_tmr\.copy([012])_q(?:\[(\d+)\])?$")
VOTER_NAME = re.compile(r"^(.*)\.g_tmr\.u_(vote|feedback[012])\.")
COPIES = 3

# Cells walked back from a copy's D pin in search of its voter. The voter
# sits behind the write multiplexer, so a few levels suffice; the limit keeps
# the walk out of the logic that computes the written value.
VOTER_DEPTH = 6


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


def constant_one(instance, port):
    """True when the port of the instance is tied to the constant 1."""
    for connection in instance.get("connections", []):
        if connection.get("port", {}).get("name") != port:
            continue
        value = str((connection.get("expr") or {}).get("constant", ""))
        match = re.fullmatch(r"(?:\d*'s?[bdhBDH])?0*1", value.strip())
        return bool(match)
    return False


def find_registers(elab, module):
    """Instances of module in the elaborated design.

    Each is (path, WIDTH, triplicated, written in every cycle).
    """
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
                found.append((".".join(here[1:]), width, triplicated, constant_one(node, "en_i")))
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
def library_cells(libraries):
    """Flip-flop cells, and the output pins of every cell, of the libraries."""
    flops = set()
    outputs = {}
    for path in libraries:
        text = Path(path).read_text(errors="replace")
        starts = list(re.finditer(r"\bcell\s*\(\s*\"?([\w$]+)\"?\s*\)\s*\{", text))
        for index, match in enumerate(starts):
            end = starts[index + 1].start() if index + 1 < len(starts) else len(text)
            body = text[match.end():end]
            if re.search(r"\b(?:ff|ff_bank)\s*\(", body):
                flops.add(match.group(1))
            pins = re.finditer(r"\bpin\s*\(\s*\"?([\w$]+)\"?\s*\)\s*\{([^{}]*)", body)
            outputs[match.group(1)] = {pin.group(1) for pin in pins
                                       if re.search(r"direction\s*:\s*\"?output", pin.group(2))}
    if not flops:
        raise Problem("no flip-flop cells in the libraries")
    return flops, outputs


def net_name(text):
    return text.strip().lstrip("\\").strip()


def read_netlist(path, flops, outputs):
    """Copy flops by (register path, bit), and the cells of the netlist.

    Returns the copies as {(register, bit): {copy number: D net}}, the cells
    as (name, is flop, input nets), and the driving cell of each net.
    """
    copies = defaultdict(dict)
    cells = []
    drivers = {}
    flop_count = 0
    current = None
    with open(path, errors="replace") as netlist:
        for line in netlist:
            if current is None:
                match = INSTANCE.match(line)
                if not match or match.group(1) not in outputs:
                    continue
                current = (match.group(1), match.group(2).lstrip("\\"), {})
                line = match.group(3)
                if not line.strip():
                    continue
            pin = PIN.match(line)
            if pin:
                current[2][pin.group(1)] = pin.group(2)
            if not line.strip().endswith(");"):
                continue

            kind, name, pins = current
            current = None
            is_flop = kind in flops
            index = len(cells)
            inputs = []
            for pin_name, connection in pins.items():
                if connection.startswith("{"):
                    raise Problem(f"{path}: cell {name} pin {pin_name} holds a bus")
                if pin_name in outputs[kind]:
                    drivers[net_name(connection)] = index
                else:
                    inputs.append(net_name(connection))
            cells.append((name, is_flop, inputs))
            if not is_flop:
                continue

            flop_count += 1
            # The tag after the last $_ names the kind of register, not the bit.
            base = name[:name.rfind("$_")] if "$_" in name else name
            copy = COPY_NAME.match(base)
            if copy:
                register, number, bit = copy.groups()
                if "D" not in pins:
                    raise Problem(f"{path}: copy flop {name} has no D pin")
                copies[(register, int(bit or 0))][int(number)] = net_name(pins["D"])
    if current is not None:
        raise Problem(f"{path}: cell {current[1]} is not closed")
    if flop_count == 0:
        raise Problem(f"{path}: no flip-flops found")
    return copies, cells, drivers


def voters_behind(net, register, cells, drivers):
    """Voters of the register found walking back from a net, up to flops."""
    found = set()
    frontier = [net]
    seen = set()
    for _ in range(VOTER_DEPTH):
        following = []
        for name in frontier:
            index = drivers.get(name)
            if index is None or index in seen:
                continue
            seen.add(index)
            cell, is_flop, inputs = cells[index]
            if is_flop:
                continue
            voter = VOTER_NAME.match(cell)
            if voter:
                # A voter of another register is a source of the written value.
                if voter.group(1) == register:
                    found.add(voter.group(2))
                continue
            following.extend(inputs)
        frontier = following
    return found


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
        flops, outputs = library_cells(args.lib)
        copies, cells, drivers = read_netlist(args.netlist, flops, outputs)
        fates = read_record(args.record) if args.record else {}
    except (OSError, ValueError, KeyError, Problem) as error:
        print(f"tmr {args.name}: FAILED, {error}")
        return 1

    triplicated = [r for r in registers if r[2]]
    bits = sum(r[1] for r in triplicated)
    lines = [f"Triplicated registers of {args.name}", ""]

    if args.rad_hard:
        if not triplicated:
            print(f"tmr {args.name}: FAILED, no triplicated {args.module} in a RAD_HARD=1 build")
            return 1
    elif triplicated:
        print(f"tmr {args.name}: FAILED, {len(triplicated)} triplicated registers in a RAD_HARD=0 build")
        return 1

    # Each protected bit must hold three distinct copy flops, each loaded
    # through a feedback voter of its own.
    short = []
    shared = []
    always = []
    by_unit = defaultdict(lambda: [0, 0, 0, 0])
    expected = set()
    for path, width, _, written in triplicated:
        unit = path.split(".")[0]
        by_unit[unit][0] += 1
        by_unit[unit][1] += width
        if written:
            always.append((path, width))
        for bit in range(width):
            expected.add((path, bit))
            bit_copies = copies.get((path, bit), {})
            by_unit[unit][2] += len(bit_copies)
            if sorted(bit_copies) != [0, 1, 2]:
                short.append((path, bit, sorted(bit_copies)))
                continue
            # An enable tied to 1 leaves no hold path, so synthesis drops the
            # feedback voters and every copy loads the written value.
            if written:
                continue
            wrong = []
            for number, d_net in sorted(bit_copies.items()):
                # The written value may read the register's own output, so
                # the output voter can stand behind any copy.
                voters = voters_behind(d_net, path, cells, drivers) - {"vote"}
                if voters == {f"feedback{number}"}:
                    by_unit[unit][3] += 1
                else:
                    wrong.append((number, sorted(voters)))
            if wrong:
                shared.append((path, bit, wrong))
    stray = sorted(key for key in copies if key not in expected)
    found_total = sum(len(copies[key]) for key in copies if key in expected)
    voters_total = sum(entry[3] for entry in by_unit.values())
    always_bits = sum(width for _, width in always)

    always_by_unit = defaultdict(int)
    for path, width in always:
        always_by_unit[path.split(".")[0]] += width
    rows = [[unit, count, width, COPIES * width, flops_found,
             COPIES * (width - always_by_unit[unit]), voters_found]
            for unit, (count, width, flops_found, voters_found) in sorted(by_unit.items())]
    rows.append(["total", len(triplicated), bits, COPIES * bits, found_total,
                 COPIES * (bits - always_bits), voters_total])
    header = ["Unit", "Registers", "Bits", "Flops expected", "Flops found", "Voters expected",
              "Voters found"]
    widths = [max(len(str(row[i])) for row in [header] + rows) for i in range(len(header))]
    for row in [header] + rows:
        lines.append("  ".join(str(value).ljust(width) if index == 0 else str(value).rjust(width)
                               for index, (value, width) in enumerate(zip(row, widths))))
    lines.append("")
    lines.append(f"{len(registers)} instances of {args.module}, {len(triplicated)} triplicated")
    if always:
        lines.append(f"{len(always)} registers ({always_bits} bits) are written in every cycle "
                     f"and have no feedback voters:")
        lines.extend(f"  {path} ({width} bits)" for path, width in always)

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
    for path, bit, wrong in shared[:args.show]:
        notes = [f"copy{number} behind {', '.join(voters) if voters else 'no voter'}"
                 for number, voters in wrong]
        lines.append(f"  {path} bit {bit}: " + "; ".join(notes))
    if len(shared) > args.show:
        lines.append(f"  and {len(shared) - args.show} more bits with shared voters")
    if stray:
        lines.append(f"{len(stray)} copy flops match no elaborated register, such as "
                     f"{stray[0][0]} bit {stray[0][1]}")

    lines.append("")
    failed = bool(short) or bool(shared) or bool(stray)
    if short:
        lines.append(f"FAILED: {len(short)} of {bits} protected bits have fewer than {COPIES} flops")
    if shared:
        lines.append(f"FAILED: {len(shared)} of {bits} protected bits lack a feedback voter "
                     f"of their own for each copy")
    if stray:
        lines.append("FAILED: the netlist and the elaborated design disagree on the copies")
    if not failed and args.rad_hard:
        lines.append(f"PASS tmr {args.name}: {bits} bits, {COPIES * bits} copy flops, "
                     f"{voters_total} feedback voters")
    elif not failed:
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
