#!/usr/bin/env python3
# =============================================================================
# equnits.py  Unit jobs of the equivalence check and their verdicts
# =============================================================================

import argparse
import json
import re
import subprocess
import sys
import time
from pathlib import Path

# -----------------------------------------------------------------------------
# Netlist reading
# -----------------------------------------------------------------------------
MODULE_HEAD = re.compile(r"^module\s+(\S+?)\s*\(")
INSTANCE_HEAD = re.compile(r"^  (\S+)\s+(\\\S+ |\S+)\s*\($")
PIN = re.compile(r"^\s*\.(\\\S+ |\S+?)\s*\((.*)\),?\s*$")
DECLARATION = re.compile(r"^\s*(input|output|inout|wire)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+ |\S+?)\s*;")
CONSTANT = re.compile(r"^(\d+)'([bh])([0-9a-fA-FxXzZ_]+)$")

BUFFERS = re.compile(r"^sg13g2_(buf|dlygate\w*)_\d+$")
INVERTERS = re.compile(r"^sg13g2_inv_\d+$")


def clean(name):
    return name.strip().lstrip("\\").strip()


def read_modules(path):
    """Returns the text of every module by name, in file order."""
    modules = {}
    current, lines = None, []
    with open(path) as text:
        for line in text:
            if current is None:
                match = MODULE_HEAD.match(line)
                if match:
                    current, lines = match.group(1), [line]
                continue
            lines.append(line)
            if line.startswith("endmodule"):
                modules[current] = "".join(lines)
                current = None
    return modules


def declarations(text):
    """Ports and wires of a module: name -> (kind, msb, lsb or None)."""
    found = {}
    for line in text.splitlines():
        match = DECLARATION.match(line)
        if match:
            kind, msb, lsb, name = match.groups()
            name = clean(name)
            if kind == "wire" and name in found:
                continue
            found[name] = (kind, int(msb) if msb else None, int(lsb) if lsb else None)
    return found


def instances(text):
    """Instances of a module as (type, name, {pin: expression})."""
    result = []
    current = None
    for line in text.splitlines():
        if current is None:
            match = INSTANCE_HEAD.match(line)
            if match and match.group(1) not in ("module", "input", "output", "wire", "assign"):
                current = (match.group(1), clean(match.group(2)), {})
            continue
        if line.strip() == ");":
            result.append(current)
            current = None
            continue
        match = PIN.match(line)
        if match:
            current[2][clean(match.group(1))] = match.group(2).strip()
    return result


def bits_of(expression, nets):
    """Bits of a connection, most significant first: net names or 0 and 1."""
    expression = expression.strip()
    if expression.startswith("{"):
        parts = split_concatenation(expression[1:-1])
        return [bit for part in parts for bit in bits_of(part, nets)]
    match = CONSTANT.match(expression)
    if match:
        width, base, digits = int(match.group(1)), match.group(2), match.group(3).replace("_", "")
        value = int(digits, 2 if base == "b" else 16)
        return [str((value >> n) & 1) for n in range(width - 1, -1, -1)]
    match = re.match(r"^(\\\S+ |\S+?)\s*\[(\d+)\]$", expression)
    if match:
        return [f"{clean(match.group(1))}[{match.group(2)}]"]
    match = re.match(r"^(\\\S+ |\S+?)\s*\[(\d+):(\d+)\]$", expression)
    if match:
        name, msb, lsb = clean(match.group(1)), int(match.group(2)), int(match.group(3))
        step = -1 if msb >= lsb else 1
        return [f"{name}[{n}]" for n in range(msb, lsb + step, step)]
    name = clean(expression)
    kind, msb, lsb = nets.get(name, ("wire", None, None))
    if msb is None:
        return [name]
    step = -1 if msb >= lsb else 1
    return [f"{name}[{n}]" for n in range(msb, lsb + step, step)]


def split_concatenation(text):
    parts, depth, start = [], 0, 0
    for index, char in enumerate(text):
        if char == "{":
            depth += 1
        elif char == "}":
            depth -= 1
        elif char == "," and depth == 0:
            parts.append(text[start:index])
            start = index + 1
    parts.append(text[start:])
    return [part.strip() for part in parts if part.strip()]


# -----------------------------------------------------------------------------
# Top level
# -----------------------------------------------------------------------------
class Top:
    """The top module of the netlist: buffers, inverters, ties and units."""

    def __init__(self, text):
        self.nets = declarations(text)
        self.units = {}
        self.source = {}    # net bit -> (net bit, inverted) of a buffer or inverter
        self.constant = {}  # net bit -> "0" or "1"
        for cell, name, pins in instances(text):
            if BUFFERS.match(cell) or INVERTERS.match(cell):
                output = pins.get("X", pins.get("Y"))
                self.source[bits_of(output, self.nets)[0]] = (
                    bits_of(pins["A"], self.nets)[0], bool(INVERTERS.match(cell)))
            elif cell == "sg13g2_tiehi":
                self.constant[bits_of(pins["L_HI"], self.nets)[0]] = "1"
            elif cell == "sg13g2_tielo":
                self.constant[bits_of(pins["L_LO"], self.nets)[0]] = "0"
            elif cell.startswith("sg13g2_"):
                raise SystemExit(f"equnits: cell {cell} {name} in the top is neither buffer, inverter nor tie")
            else:
                self.units[name] = (cell, pins)

    def root(self, bit):
        """Follows buffers and inverters back: (net bit or constant, inverted)."""
        inverted = False
        seen = set()
        while bit in self.source and bit not in seen:
            seen.add(bit)
            bit, flip = self.source[bit]
            inverted ^= flip
        if bit in self.constant:
            value = int(self.constant[bit]) ^ int(inverted)
            return str(value), False
        if bit in ("0", "1"):
            return str(int(bit) ^ int(inverted)), False
        return bit, inverted


# -----------------------------------------------------------------------------
# Unit wrappers
# -----------------------------------------------------------------------------
def unit_ports(text):
    """Ports of a netlist module in order, with direction and range."""
    head = text[: text.index(";")]
    names = [clean(name) for name in re.findall(r"\\\S+ |[^\s(),]+", head)[2:]]
    found = declarations(text)
    return [(name, found[name][0], found[name][1], found[name][2]) for name in names]


def reference_ports(path):
    """Ports of a reference written by the synthesis tool: name -> (dir, width)."""
    ports = {}
    order = []
    for line in Path(path).read_text().splitlines():
        match = re.match(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+)\s*;", line)
        if match:
            direction, msb, lsb, name = match.groups()
            width = int(msb) - int(lsb) + 1 if msb else 1
            ports[name] = (direction, width)
            order.append(name)
        elif line.startswith("endmodule"):
            break
    return ports, order


def port_bit(name, msb, lsb, index):
    """RTL port and bit of one bit of a netlist port."""
    match = re.match(r"^(.+)\[(\d+)\]$", name)
    if match and msb is None:
        return match.group(1), int(match.group(2))
    if msb is None:
        return name, 0
    return name, index


def closure(modules, top):
    needed, seen = [top], set()
    while needed:
        name = needed.pop()
        if name in seen:
            continue
        seen.add(name)
        for cell, _, _ in instances(modules[name]):
            if cell in modules and cell not in seen:
                needed.append(cell)
    return [name for name in modules if name in seen]


def escaped(name):
    return name if re.match(r"^[A-Za-z_][A-Za-z0-9_$]*$", name) else f"\\{name} "


def prepare_job(modules, top, analysis, name, members, folder):
    """Writes the candidate and the reference wrapper of one job, which holds
    one unit or several that are proved together. Both wrappers have one port
    for each signal that enters the job and one for each output bit that the
    netlist keeps, named as the signals of the RTL top."""
    rtl, declared, directions, producer, carries, duties = analysis
    source_of = {value: net for net, value in carries.items()}
    signals = {}
    for instance, (unit, _) in members.items():
        for port, signal in rtl[instance].items():
            if port in directions[instance]:
                signals[signal] = directions[instance][port][1]
    inside = {signal for signal in signals if producer.get(signal, (None,))[0] in members}

    def signal_bit(signal, bit):
        return f"{signal}[{bit}]" if signals.get(signal, 2) > 1 else signal

    def net_name(net):
        return escaped(f"eqn.{net}")

    # Candidate: the netlist units, each input bit wired to the net that it
    # reads in the top, with buffers left out and inverters rebuilt
    candidate, cells, used_inputs = [], [], set()
    wire_names = set()

    def tie(root):
        wire = f"eq_tie{root}"
        if wire not in wire_names:
            wire_names.add(wire)
            cells.append(f"  sg13g2_tie{'hi' if root == '1' else 'lo'} eq_tie_cell{root} "
                         f"(.{'L_HI' if root == '1' else 'L_LO'}({wire}));")
        return wire

    def invert(source):
        wire = f"eq_inv{len(wire_names)}"
        wire_names.add(wire)
        cells.append(f"  sg13g2_inv_1 {wire}_cell (.Y({wire}), .A({source}));")
        return wire

    # The signal that each root net stands for at the ports of the members.
    # A bit from outside the job is taken as the signal of the RTL, since
    # where the netlist reads another net for it, the producer's job proves
    # the two equal.
    expected_at = {}
    for instance in members:
        cell, pins = top.units[instance]
        for pin, connection in pins.items():
            if pin.startswith("_port"):
                continue
            direction, pairs = port_bits(declared[cell], pin, connection, top.nets)
            if direction != "input":
                continue
            for (port, bit), net in pairs:
                if net is not None:
                    root, inverted = top.root(net)
                    expected_at.setdefault(root, (rtl[instance][port], bit, inverted))

    def read(net, expected=None):
        root, inverted = top.root(net)
        if expected is None and root in expected_at:
            signal, bit, port_inverted = expected_at[root]
            if signal not in inside:
                source = signal_bit(signal, bit)
                return invert(source) if inverted != port_inverted else source
        if expected is not None and expected[0] not in inside:
            return signal_bit(*expected)
        if root in ("0", "1"):
            return tie(root)
        if root not in carries:
            raise SystemExit(f"equnits: {name}: net {root} carries no known signal")
        signal, bit = carries[root]
        if signal in inside:
            source = net_name(root)
        else:
            if signal not in signals:
                signals[signal] = None
            used_inputs.add(signal)
            source = signal_bit(signal, bit) if signals[signal] is not None else None
            if source is None:
                raise SystemExit(f"equnits: {name}: a unit reads {signal}, which no member has as a port")
        return invert(source) if inverted else source

    kept = {}
    for instance, (unit, _) in members.items():
        cell, pins = top.units[instance]
        pin_lines = []
        for pin, connection in pins.items():
            direction, pairs = port_bits(declared[cell], pin, connection, top.nets)
            if pin.startswith("_port") and direction != "input":
                raise SystemExit(f"equnits: {instance} has an extra output {pin}")
            bits = []
            for (port, bit), net in pairs:
                if direction == "output":
                    if net is None:
                        bits.append(None)
                        continue
                    wire_names.add(net_name(net))
                    bits.append(net_name(net))
                    if not pin.startswith("_port"):
                        kept.setdefault(rtl[instance][port], set()).add(bit)
                elif pin.startswith("_port"):
                    bits.append(read(net) if net is not None else None)
                else:
                    bits.append(read(net, (rtl[instance][port], bit)) if net is not None else None)
            if any(bit is None for bit in bits):
                if len(bits) == 1:
                    pin_lines.append(f"    .{escaped(pin)}()")
                    continue
                raise SystemExit(f"equnits: {instance}.{pin} is connected in part")
            expression = bits[0] if len(bits) == 1 else "{" + ", ".join(bits) + "}"
            pin_lines.append(f"    .{escaped(pin)}({expression})")
        candidate.append(f"  {cell} {escaped('u.' + instance)} (\n" + ",\n".join(pin_lines) + "\n  );")

    # Ports of both wrappers
    outputs = []
    for signal in sorted(kept):
        width = signals[signal]
        if len(kept[signal]) == width:
            outputs.append((signal, width, [(signal, bit) for bit in range(width)]))
        else:
            outputs += [(f"{signal}[{bit}]", 1, [(signal, bit)]) for bit in sorted(kept[signal])]
    job_duties = []
    for instance in members:
        for (port, bit), (source, inverted) in sorted(duties[instance].items()):
            job_duties.append((rtl[instance][port], bit, instance, source, inverted))

    def pin_net(signal, bit):
        """The candidate's net for a bit of a signal."""
        if signal in inside:
            net = source_of.get((signal, bit))
            if net is None or net_name(net) not in wire_names:
                raise SystemExit(f"equnits: {name}: {signal}[{bit}] has no net in the netlist")
            return net_name(net)
        used_inputs.add(signal)
        return signal_bit(signal, bit)

    for number, (signal, bit, instance, source, inverted) in enumerate(job_duties):
        wire = f"eq_duty{number}"
        if source in ("0", "1"):
            cells.append(f"  sg13g2_tie{'hi' if source == '1' else 'lo'} {wire}_cell "
                         f"(.{'L_HI' if source == '1' else 'L_LO'}({wire}));")
        else:
            other = pin_net(rtl[instance][source[0]], source[1])
            kind, pin = ("inv_1", "Y") if inverted else ("buf_1", "X")
            cells.append(f"  sg13g2_{kind} {wire}_cell (.{pin}({wire}), .A({other}));")
    for signal, width, bits in outputs:
        for position, (sig, bit) in enumerate(bits):
            target = f"{escaped(signal)}[{bit}]" if width > 1 else escaped(signal)
            cells.append(f"  sg13g2_buf_1 eq_out{len(cells)} (.X({target}), .A({pin_net(sig, bit)}));")

    inputs = sorted(signal for signal in signals if signal not in inside and signals[signal] is not None)

    def declare(direction, port, width, logic=""):
        return f"  {direction} {logic}" + (f"[{width - 1}:0] " if width > 1 else "") + escaped(port) + ";"

    wrapper = f"eq_{name}"
    duty_names = [f"eq_duty{n}" for n in range(len(job_duties))]
    port_names = [escaped(port) for port in inputs] + [escaped(o[0]) for o in outputs] + duty_names
    head = [f"module {wrapper}({', '.join(port_names)});"]
    net = [line for line in head]
    net += [declare("input", port, signals[port]) for port in inputs]
    net += [declare("output", port, width) for port, width, _ in outputs]
    net += [f"  output {duty};" for duty in duty_names]
    net += [f"  wire {wire};" for wire in sorted(wire_names)]
    net += cells + candidate + ["endmodule"]
    with open(folder / "in" / "net.v", "w") as out:
        done = set()
        for instance in members:
            for module in closure(modules, top.units[instance][0]):
                if module not in done:
                    done.add(module)
                    out.write(modules[module])
        out.write("\n".join(net) + "\n")

    # Reference: the RTL units wired as in the RTL top
    reference = list(head)
    reference += [declare("input", port, signals[port], "logic ") for port in inputs]
    reference += [declare("output", port, width, "logic ") for port, width, _ in outputs]
    reference += [f"  output logic {duty};" for duty in duty_names]
    for signal in sorted(inside):
        width = signals[signal]
        reference.append(f"  logic " + (f"[{width - 1}:0] " if width > 1 else "") + f"eqs_{signal};")
    for instance, (unit, params) in members.items():
        parameters = ", ".join(f".{key}({value})" for key, value in params)
        connections = []
        for port in directions[instance]:
            signal = rtl[instance].get(port)
            if signal is None:
                raise SystemExit(f"equnits: {instance}.{port} is not connected in the RTL top")
            connections.append(f"    .{port}({'eqs_' + signal if signal in inside else signal})")
        reference.append(f"  {unit} " + (f"#({parameters}) " if parameters else "") +
                         f"{escaped('u.' + instance)} (\n" + ",\n".join(connections) + "\n  );")
    for port, width, bits in outputs:
        if port in signals:
            reference.append(f"  assign {port} = eqs_{port};")
        else:
            signal, bit = bits[0]
            reference.append(f"  assign {escaped(port)} = eqs_{signal}" + (f"[{bit}];" if signals[signal] > 1 else ";"))
    for duty, (signal, bit, *_rest) in zip(duty_names, job_duties):
        reference.append(f"  assign {duty} = eqs_{signal}" + (f"[{bit}];" if signals[signal] > 1 else ";"))
    reference.append("endmodule")
    (folder / "wrapper.sv").write_text("\n".join(reference) + "\n")

    record = {
        "job": name, "units": list(members), "inputs": inputs,
        "outputs_kept": {signal: len(bits) for signal, bits in kept.items()},
        "duties": [f"{duty}: {signal}[{bit}] equals " +
                   (source if source in ("0", "1") else ("~" if inverted else "") + f"{source[0]}[{source[1]}]")
                   for duty, (signal, bit, instance, source, inverted) in zip(duty_names, job_duties)],
    }
    (folder / "ports.json").write_text(json.dumps(record, indent=1) + "\n")
    return record, len(cells)


# -----------------------------------------------------------------------------
# Connections of the top
# -----------------------------------------------------------------------------
RTL_INSTANCE = re.compile(r"^\s*(pag_\w+)\s*(?:#\s*\((?:[^;]*?)\)\s*)?(u_\w+)\s*\((.*?)\);", re.S | re.M)
RTL_PIN = re.compile(r"\.(\w+)\s*\(\s*(\w*)\s*\)")


def rtl_connections(path):
    """Unit instances of the RTL top: instance -> (module, {port: signal})."""
    text = re.sub(r"//[^\n]*", "", Path(path).read_text())
    found = {}
    for module, instance, body in RTL_INSTANCE.findall(text):
        found[instance] = (module, {port: signal for port, signal in RTL_PIN.findall(body)})
    return found


def port_bits(ports, name, connection, nets):
    """Pairs of (port, bit) and net bit for one pin of a unit instance."""
    direction, msb, lsb = ports[name]
    net_bits = bits_of(connection, nets)
    if msb is None:
        return direction, [(port_bit(name, None, None, None), net_bits[0] if net_bits else None)]
    indexes = list(range(msb, lsb - 1, -1)) if msb >= lsb else list(range(msb, lsb + 1))
    return direction, [((name, index), net_bits[n] if n < len(net_bits) else None)
                       for n, index in enumerate(indexes)]


def prepare(args):
    """Checks the wiring of the top and writes the job inputs of each unit."""
    modules = read_modules(args.netlist)
    if args.top not in modules:
        raise SystemExit(f"equnits: no module {args.top} in {args.netlist}")
    top = Top(modules[args.top])
    rtl = rtl_connections(args.rtl)
    units = {}
    for entry in args.unit:
        unit, instance, *params = entry.split(":")
        units[instance] = (unit, [tuple(p.split("=", 1)) for p in params if p])
    if set(units) != set(top.units):
        raise SystemExit(f"equnits: the top holds {sorted(top.units)}, the jobs name {sorted(units)}")
    declared = {cell: {port: (direction, msb, lsb) for port, direction, msb, lsb in unit_ports(modules[cell])}
                for cell, _ in top.units.values()}
    directions = {instance: reference_ports(Path(args.dir) / "plain" / f"{unit}.v")[0]
                  for instance, (unit, _) in units.items()}

    def rtl_instance(instance):
        base = instance.split(".")[-1]
        if base not in rtl:
            raise SystemExit(f"equnits: instance {instance} is not in the RTL top")
        return rtl[base][1]

    # The unit output port behind each signal of the RTL top
    producer = {}
    for instance in units:
        for port, signal in rtl_instance(instance).items():
            if port in directions[instance] and directions[instance][port][0] == "output":
                producer[signal] = (instance, port)

    # What each root net carries: a top input bit or a unit output bit
    carries = {}
    for name, (kind, msb, lsb) in top.nets.items():
        if kind == "input":
            for bit in (range(min(msb, lsb), max(msb, lsb) + 1) if msb is not None else [0]):
                carries[f"{name}[{bit}]" if msb is not None else name] = (name, bit)
    for instance, (cell, pins) in top.units.items():
        connections = rtl_instance(instance)
        for pin, connection in pins.items():
            direction, pairs = port_bits(declared[cell], pin, connection, top.nets)
            if direction != "output":
                continue
            for (port, bit), net in pairs:
                if net is not None:
                    carries[net] = (connections[port], bit)

    # Every input bit of a unit and every output bit of the top must read its
    # own signal. A tie or an equal signal of the producing unit becomes a
    # duty of that unit's proof.
    checked, faults = 0, []
    duties = {instance: {} for instance in units}

    def expect(where, net, signal, bit):
        nonlocal checked
        checked += 1
        root, inverted = top.root(net) if net is not None else (None, False)
        got = root if root in ("0", "1") else carries.get(root)
        if got == (signal, bit) and not inverted:
            return
        if signal not in producer:
            faults.append(f"{where} reads {got or root}, expected the top input {signal}[{bit}]")
            return
        instance, port = producer[signal]
        if got in ("0", "1"):
            duties[instance][(port, bit)] = (got, False)
            return
        if got is None:
            faults.append(f"{where} reads {root}, which carries no known signal, expected {signal}[{bit}]")
            return
        other = [p for p, s in rtl_instance(instance).items() if s == got[0]]
        if not other:
            faults.append(f"{where} reads {'~' if inverted else ''}{got[0]}[{got[1]}], "
                          f"expected {signal}[{bit}], and {instance} has no port on it")
            return
        duties[instance][(port, bit)] = ((other[0], got[1]), inverted)

    for instance, (cell, pins) in sorted(top.units.items()):
        connections = rtl_instance(instance)
        for pin, connection in pins.items():
            if pin.startswith("_port"):
                continue
            direction, pairs = port_bits(declared[cell], pin, connection, top.nets)
            if direction != "input":
                continue
            for (port, bit), net in pairs:
                if port not in connections:
                    faults.append(f"{instance}.{port} is not connected in the RTL top")
                    continue
                expect(f"{instance}.{port}[{bit}]", net, connections[port], bit)
    for name, (kind, msb, lsb) in sorted(top.nets.items()):
        if kind != "output":
            continue
        for bit in (range(min(msb, lsb), max(msb, lsb) + 1) if msb is not None else [0]):
            expect(f"output {name}[{bit}]", f"{name}[{bit}]" if msb is not None else name, name, bit)

    total_duties = sum(len(d) for d in duties.values())
    lines = [f"wiring: {checked} port bits checked, {len(faults)} faults, "
             f"{total_duties} left to the unit proofs"]
    lines += [f"fault: {line}" for line in faults]
    for instance, items in sorted(duties.items()):
        for (port, bit), (source, inverted) in sorted(items.items()):
            text = source if source in ("0", "1") else ("~" if inverted else "") + f"{source[0]}[{source[1]}]"
            lines.append(f"duty: {instance}.{port}[{bit}] equals {text}")
    Path(args.dir, "glue.txt").write_text("\n".join(lines) + "\n")
    print(lines[0])
    for line in lines[1:11]:
        print("  " + line)

    analysis = ({instance: rtl_instance(instance) for instance in units}, declared, directions,
                producer, carries, duties)
    jobs = args.job or [f"{unit}={unit}" for unit, _ in units.values()]
    by_unit = {unit: instance for instance, (unit, _) in units.items()}
    for job in jobs:
        name, _, names = job.partition("=")
        members = {by_unit[unit]: units[by_unit[unit]] for unit in names.split("+")}
        folder = Path(args.dir) / name
        (folder / "in").mkdir(parents=True, exist_ok=True)
        record, cells = prepare_job(modules, top, analysis, name, members, folder)
        print(f"{name}: {len(record['inputs'])} input signals, {sum(record['outputs_kept'].values())} output bits, "
              f"{len(record['duties'])} duties")
    return 0


# -----------------------------------------------------------------------------
# Jobs and runs
# -----------------------------------------------------------------------------
def write_job(args):
    """Writes the job of one unit. The inputs lie in in/ below the folder in
    which the checker runs."""
    libraries = ", ".join(f"'{library}'" for library in args.lib)
    lines = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/net.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        f"liberty_files: [{libraries}]",
        "mode: replace",
        f"golden_x: {args.golden_x}",
        "coarse_cells: true",
        "clock: ['clk']",
        "hints: ['in/stages']",
        f"budget_wall_s: {args.wall}",
        f"budget_rss_gb: {args.rss}",
        f"threads: {args.threads}",
        "report_json: report.json",
        "log_file: eqcheck.log",
    ]
    if args.race_hold:
        lines.append("race: hold")
    Path(args.job).write_text("\n".join(lines) + "\n")
    return 0


def run(args):
    """Runs one check in its folder and records its verdict. Only exit code 0
    is a pass."""
    folder = Path(args.dir)
    if not args.dir or not folder.is_dir() or folder.resolve() == Path.cwd().resolve():
        print(f"fail   {args.name:<14}       no job folder {args.dir}")
        return 0
    status = folder / "status"
    status.unlink(missing_ok=True)
    started = time.monotonic()
    with open(folder / "run.log", "w") as out:
        out.write("$ " + " ".join(args.command) + "\n")
        out.flush()
        try:
            code = subprocess.run(args.command, cwd=folder, stdout=out, stderr=subprocess.STDOUT,
                                  stdin=subprocess.DEVNULL, timeout=args.timeout).returncode
            note = ""
        except subprocess.TimeoutExpired:
            code, note = None, f"no verdict after {args.timeout:.0f} s"
        except OSError as error:
            code, note = None, f"cannot start {args.command[0]}: {error.strerror}"
    seconds = time.monotonic() - started
    verdict = ""
    for line in (folder / "run.log").read_text(errors="replace").splitlines():
        match = re.search(r"Verdict: (.*)$", line)
        if match:
            verdict = match.group(1)
    word = "pass" if code == 0 else "fail"
    detail = note or f"exit {code}" + (f": {verdict}" if verdict else "")
    status.write_text(f"{word} {seconds:.0f} {detail}\n")
    print(f"{word:<6} {args.name:<14} {seconds:7.0f} s  {detail[:160]}")
    return 0


def summary(args):
    passed, failed = 0, 0
    for name in args.units:
        path = Path(args.dir) / name / "status"
        text = path.read_text().split(None, 2) if path.exists() else []
        if text and text[0] == "pass":
            passed += 1
            print(f"pass   {name:<14} {text[1]:>6} s")
        else:
            failed += 1
            print(f"fail   {name:<14} " + (f"{text[1]:>6} s  {text[2].strip()[:160]}" if text else "no verdict"))
    if args.glue:
        path = Path(args.glue)
        lines = path.read_text().splitlines() if path.exists() else []
        clean_glue = bool(lines) and " 0 faults," in lines[0]
        if clean_glue:
            passed += 1
        else:
            failed += 1
        print(f"{'pass' if clean_glue else 'fail':<6} {'top wiring':<14} " + (lines[0] if lines else "no report"))
        for line in [line for line in lines if line.startswith("fault")][:10]:
            print("       " + line)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


def main():
    parser = argparse.ArgumentParser(prog="equnits.py")
    commands = parser.add_subparsers(dest="step", required=True)
    step = commands.add_parser("prepare")
    step.add_argument("--netlist", required=True)
    step.add_argument("--top", required=True)
    step.add_argument("--dir", required=True)
    step.add_argument("--rtl", required=True)
    step.add_argument("--unit", action="append", default=[])
    step.add_argument("--job", action="append", default=[])
    step.set_defaults(function=prepare)
    step = commands.add_parser("job")
    step.add_argument("--job", required=True)
    step.add_argument("--top", required=True)
    step.add_argument("--lib", action="append", default=[])
    step.add_argument("--golden-x", default="dont_care")
    step.add_argument("--wall", type=int, default=3600)
    step.add_argument("--rss", type=int, default=8)
    step.add_argument("--threads", type=int, default=4)
    step.add_argument("--race-hold", action="store_true")
    step.set_defaults(function=write_job)
    step = commands.add_parser("run")
    step.add_argument("--dir", required=True)
    step.add_argument("--name", required=True)
    step.add_argument("--timeout", type=float, required=True)
    step.add_argument("command", nargs=argparse.REMAINDER)
    step.set_defaults(function=run)
    step = commands.add_parser("summary")
    step.add_argument("--dir", required=True)
    step.add_argument("--glue")
    step.add_argument("units", nargs="*")
    step.set_defaults(function=summary)
    args = parser.parse_args()
    if args.step == "run" and args.command[:1] == ["--"]:
        args.command = args.command[1:]
    return args.function(args)


if __name__ == "__main__":
    sys.exit(main())
