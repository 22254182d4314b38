#!/usr/bin/env python3
# =============================================================================
# equnits.py  Unit jobs of the equivalence check and their verdicts
# =============================================================================

import argparse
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
SELECT = re.compile(r"^(\\\S+ |\S+?)\s*\[(\d+)(?::(\d+))?\]$")

BUFFERS = re.compile(r"^sg13g2_(buf|dlygate\w*)_\d+$")
INVERTERS = re.compile(r"^sg13g2_inv_\d+$")


def clean(name):
    return name.strip().lstrip("\\").strip()


def escaped(name):
    return name if re.match(r"^[A-Za-z_][A-Za-z0-9_$]*$", name) else f"\\{name} "


def span(msb, lsb):
    step = -1 if msb >= lsb else 1
    return range(msb, lsb + step, step)


def top_bits(name, msb, lsb):
    """Bit names of a port of the top, with their indexes."""
    if msb is None:
        return [(name, 0)]
    return [(f"{name}[{bit}]", bit) for bit in span(min(msb, lsb), max(msb, lsb))]


def read_modules(path):
    """Text of every module by name, in file order."""
    modules, current = {}, None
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
    """Ports and wires of a module: name -> (kind, msb, lsb), None for a bit."""
    found = {}
    for line in text.splitlines():
        match = DECLARATION.match(line)
        if match:
            kind, msb, lsb, name = match.groups()
            name = clean(name)
            if kind != "wire" or name not in found:
                found[name] = (kind, int(msb) if msb else None, int(lsb) if lsb else None)
    return found


def instances(text):
    """Instances of a module as (type, name, {pin: expression})."""
    result, current = [], None
    for line in text.splitlines():
        if current is None:
            match = INSTANCE_HEAD.match(line)
            if match and match.group(1) not in ("module", "input", "output", "wire", "assign"):
                current = (match.group(1), clean(match.group(2)), {})
        elif line.strip() == ");":
            result.append(current)
            current = None
        else:
            match = PIN.match(line)
            if match:
                current[2][clean(match.group(1))] = match.group(2).strip()
    return result


def split_concatenation(text):
    parts, depth, start = [], 0, 0
    for index, char in enumerate(text):
        depth += {"{": 1, "}": -1}.get(char, 0)
        if char == "," and depth == 0:
            parts.append(text[start:index])
            start = index + 1
    parts.append(text[start:])
    return [part.strip() for part in parts if part.strip()]


def bits_of(expression, nets):
    """Bits of a connection, most significant first: net bits or 0 and 1."""
    expression = expression.strip()
    if expression.startswith("{"):
        return [bit for part in split_concatenation(expression[1:-1]) for bit in bits_of(part, nets)]
    match = CONSTANT.match(expression)
    if match:
        width, digits = int(match.group(1)), match.group(3).replace("_", "")
        value = int(digits, 2 if match.group(2) == "b" else 16)
        return [str((value >> n) & 1) for n in range(width - 1, -1, -1)]
    match = SELECT.match(expression)
    if match:
        name, msb, lsb = clean(match.group(1)), int(match.group(2)), match.group(3)
        return [f"{name}[{n}]" for n in span(msb, int(lsb) if lsb else msb)]
    name = clean(expression)
    _, msb, lsb = nets.get(name, ("wire", None, None))
    return [name] if msb is None else [f"{name}[{n}]" for n in span(msb, lsb)]


def port_bits(ports, name, connection, nets):
    """Direction and the pairs of (port, bit) and net bit of one pin."""
    direction, msb, lsb = ports[name]
    net_bits = bits_of(connection, nets)
    if msb is None:
        # a port split into bits is named like port[3]
        match = re.match(r"^(.+)\[(\d+)\]$", name)
        port = (match.group(1), int(match.group(2))) if match else (name, 0)
        return direction, [(port, net_bits[0] if net_bits else None)]
    return direction, [((name, index), net_bits[n] if n < len(net_bits) else None)
                       for n, index in enumerate(span(msb, lsb))]


def unit_ports(text):
    """Ports of a netlist module: name -> (direction, msb, lsb)."""
    found = declarations(text)
    head = text[: text.index(";")]
    return {name: found[name] for name in (clean(n) for n in re.findall(r"\\\S+ |[^\s(),]+", head)[2:])}


def reference_ports(path):
    """Ports of a reference of the synthesis tool: name -> (direction, width)."""
    found = declarations(Path(path).read_text().split("\nendmodule", 1)[0])
    return {name: (kind, 1 if msb is None else msb - lsb + 1)
            for name, (kind, msb, lsb) in found.items() if kind in ("input", "output")}


def closure(modules, top):
    """Modules that top instantiates, itself included, in file order."""
    needed, seen = [top], set()
    while needed:
        name = needed.pop()
        if name not in seen:
            seen.add(name)
            needed += [cell for cell, _, _ in instances(modules[name]) if cell in modules]
    return [name for name in modules if name in seen]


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
            elif cell in ("sg13g2_tiehi", "sg13g2_tielo"):
                pin = "L_HI" if cell == "sg13g2_tiehi" else "L_LO"
                self.constant[bits_of(pins[pin], self.nets)[0]] = "1" if pin == "L_HI" else "0"
            elif cell.startswith("sg13g2_"):
                raise SystemExit(f"equnits: cell {cell} {name} in the top is neither buffer, inverter nor tie")
            else:
                self.units[name] = (cell, pins)

    def root(self, bit):
        """Follows buffers and inverters back: (net bit or constant, inverted)."""
        inverted, seen = False, set()
        while bit in self.source and bit not in seen:
            seen.add(bit)
            bit, flip = self.source[bit]
            inverted ^= flip
        bit = self.constant.get(bit, bit)
        if bit in ("0", "1"):
            return str(int(bit) ^ int(inverted)), False
        return bit, inverted


def tie_cell(cell, wire, value):
    pin = "L_HI" if value == "1" else "L_LO"
    return f"  sg13g2_tie{'hi' if value == '1' else 'lo'} {cell} (.{pin}({wire}));"


def duty_text(source, inverted):
    return source if source in ("0", "1") else ("~" if inverted else "") + f"{source[0]}[{source[1]}]"


# -----------------------------------------------------------------------------
# Job wrappers
# -----------------------------------------------------------------------------
def prepare_job(modules, top, analysis, name, members, folder):
    """Writes the candidate and the reference wrapper of one job, which holds
    one unit or several that are proved together. Both wrappers have one port
    for each signal that enters the job and one for each output bit that the
    netlist keeps, named as the signals of the RTL top."""
    rtl, declared, directions, producer, carries, duties, assumed = analysis
    source_of = {value: net for net, value in carries.items()}
    signals = {}
    for instance in members:
        for port, signal in rtl[instance].items():
            if port in directions[instance]:
                signals[signal] = directions[instance][port][1]
    inside = {signal for signal in signals if producer.get(signal, (None,))[0] in members}

    # An input that is assumed equal to another output of its producer may be
    # read through that output alone, so the other one enters the job as well
    for (signal, _), value in assumed.items():
        if signal in signals and signal not in inside and isinstance(value, tuple) \
                and value[0] not in signals:
            instance, port = producer[value[0]]
            signals[value[0]] = directions[instance][port][1]

    def signal_bit(signal, bit):
        return f"{signal}[{bit}]" if signals.get(signal, 2) > 1 else signal

    def net_name(net):
        return escaped(f"eqn.{net}")

    # Candidate: the netlist units, each input bit wired to the net that it
    # reads in the top, with buffers left out and inverters rebuilt
    candidate, cells, wire_names = [], [], set()

    def tie(value):
        wire = f"eq_tie{value}"
        if wire not in wire_names:
            wire_names.add(wire)
            cells.append(tie_cell(f"eq_tie_cell{value}", wire, value))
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
            direction, pairs = port_bits(declared[cell], pin, connection, top.nets)
            if direction == "input" and not pin.startswith("_port"):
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
            value = assumed.get(expected)
            if value is None:
                return signal_bit(*expected)
            return tie(value[-1]) if isinstance(value, str) else signal_bit(*value)
        if root in ("0", "1"):
            return tie(root)
        if root not in carries:
            raise SystemExit(f"equnits: {name}: net {root} carries no known signal")
        signal, bit = carries[root]
        if signal in inside:
            source = net_name(root)
        elif signal in signals:
            source = signal_bit(signal, bit)
        else:
            raise SystemExit(f"equnits: {name}: a unit reads {signal}, which no member has as a port")
        return invert(source) if inverted else source

    kept = {}
    for instance in members:
        cell, pins = top.units[instance]
        pin_lines = []
        for pin, connection in pins.items():
            direction, pairs = port_bits(declared[cell], pin, connection, top.nets)
            extra = pin.startswith("_port")
            if extra and direction != "input":
                raise SystemExit(f"equnits: {instance} has an extra output {pin}")
            bits = []
            for (port, bit), net in pairs:
                if net is None:
                    bits.append(None)
                elif direction == "output":
                    wire_names.add(net_name(net))
                    bits.append(net_name(net))
                    if not extra:
                        kept.setdefault(rtl[instance][port], set()).add(bit)
                else:
                    bits.append(read(net, None if extra else (rtl[instance][port], bit)))
            if None in bits:
                if len(bits) > 1:
                    raise SystemExit(f"equnits: {instance}.{pin} is connected in part")
                pin_lines.append(f"    .{escaped(pin)}()")
            else:
                expression = bits[0] if len(bits) == 1 else "{" + ", ".join(bits) + "}"
                pin_lines.append(f"    .{escaped(pin)}({expression})")
        candidate.append(f"  {cell} {escaped('u.' + instance)} (\n" + ",\n".join(pin_lines) + "\n  );")

    # Ports of both wrappers. A signal between two members that no other unit
    # and no top output reads stays inside the job: the netlist may differ on
    # it where its reader ignores it.
    read_outside = {signal for instance, ports in rtl.items() if instance not in members
                    for port, signal in ports.items()
                    if directions[instance].get(port, ("",))[0] == "input"}
    read_outside |= {name for name, (kind, _, _) in top.nets.items() if kind == "output"}
    readers = {signal for instance in members for port, signal in rtl[instance].items()
               if directions[instance].get(port, ("",))[0] == "input"}
    outputs = []
    for signal in sorted(kept):
        if signal in readers and signal not in read_outside:
            continue
        width = signals[signal]
        if len(kept[signal]) == width:
            outputs.append((signal, width, [(signal, bit) for bit in range(width)]))
        else:
            outputs += [(f"{signal}[{bit}]", 1, [(signal, bit)]) for bit in sorted(kept[signal])]
    job_duties = [(rtl[instance][port], bit, instance, source, inverted)
                  for instance in members
                  for (port, bit), (source, inverted) in sorted(duties[instance].items())]
    duty_names = [f"eq_duty{n}" for n in range(len(job_duties))]

    def pin_net(signal, bit):
        """The candidate's net for a bit of a signal."""
        if signal not in inside:
            return signal_bit(signal, bit)
        net = source_of.get((signal, bit))
        if net is None or net_name(net) not in wire_names:
            raise SystemExit(f"equnits: {name}: {signal}[{bit}] has no net in the netlist")
        return net_name(net)

    for wire, (signal, bit, instance, source, inverted) in zip(duty_names, job_duties):
        if source in ("0", "1"):
            cells.append(tie_cell(f"{wire}_cell", wire, source))
        else:
            other = pin_net(rtl[instance][source[0]], source[1])
            kind, pin = ("inv_1", "Y") if inverted else ("buf_1", "X")
            cells.append(f"  sg13g2_{kind} {wire}_cell (.{pin}({wire}), .A({other}));")
    for signal, width, bits in outputs:
        for sig, bit in bits:
            target = f"{escaped(signal)}[{bit}]" if width > 1 else escaped(signal)
            cells.append(f"  sg13g2_buf_1 eq_out{len(cells)} (.X({target}), .A({pin_net(sig, bit)}));")

    inputs = sorted(signal for signal in signals if signal not in inside)

    def declare(direction, port, width, logic=""):
        return f"  {direction} {logic}" + (f"[{width - 1}:0] " if width > 1 else "") + escaped(port) + ";"

    port_names = [escaped(port) for port in inputs] + [escaped(o[0]) for o in outputs] + duty_names
    head = [f"module eq_{name}({', '.join(port_names)});"]
    net = head + [declare("input", port, signals[port]) for port in inputs]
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
    reference = head + [declare("input", port, signals[port], "logic ") for port in inputs]
    reference += [declare("output", port, width, "logic ") for port, width, _ in outputs]
    reference += [f"  output logic {duty};" for duty in duty_names]
    for signal in sorted(inside):
        width = signals[signal]
        reference.append("  logic " + (f"[{width - 1}:0] " if width > 1 else "") + f"eqs_{signal};")

    def reference_bit(signal, bit):
        if signal not in signals:
            raise SystemExit(f"equnits: {name}: an assumption reads {signal}, which no member has as a port")
        return ("eqs_" if signal in inside else "") + signal_bit(signal, bit)

    fixed = sorted({signal for signal, _ in assumed if signal in signals and signal not in inside})
    for signal in fixed:
        width = signals[signal]
        reference.append("  logic " + (f"[{width - 1}:0] " if width > 1 else "") + f"eqa_{signal};")
        reference += ["  always_comb begin", f"    eqa_{signal} = {signal};"]
        for (other, bit), value in sorted(assumed.items()):
            if other == signal:
                value = value if isinstance(value, str) else reference_bit(*value)
                reference.append(f"    {'eqa_' + signal_bit(signal, bit)} = {value};")
        reference.append("  end")
    for instance, (unit, params) in members.items():
        parameters = ", ".join(f".{key}({value})" for key, value in params)
        connections = []
        for port in directions[instance]:
            signal = rtl[instance].get(port)
            if signal is None:
                raise SystemExit(f"equnits: {instance}.{port} is not connected in the RTL top")
            prefix = "eqs_" if signal in inside else "eqa_" if signal in fixed else ""
            connections.append(f"    .{port}({prefix}{signal})")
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
    print(f"{name}: {len(inputs)} input signals, {sum(len(bits) for _, _, bits in outputs)} output bits, "
          f"{len(job_duties)} duties")


# -----------------------------------------------------------------------------
# Connections of the top
# -----------------------------------------------------------------------------
RTL_INSTANCE = re.compile(r"^\s*(pag_\w+)\s*(?:#\s*\((?:[^;]*?)\)\s*)?(u_\w+)\s*\((.*?)\);", re.S | re.M)
RTL_PIN = re.compile(r"\.(\w+)\s*\(\s*(\w*)\s*\)")


def rtl_connections(path):
    """Unit instances of the RTL top: instance -> {port: signal}."""
    text = re.sub(r"//[^\n]*", "", Path(path).read_text())
    return {instance: dict(RTL_PIN.findall(body)) for _, instance, body in RTL_INSTANCE.findall(text)}


def prepare(args):
    """Checks the wiring of the top and writes the inputs of each job."""
    modules = read_modules(args.netlist)
    if args.top not in modules:
        raise SystemExit(f"equnits: no module {args.top} in {args.netlist}")
    top = Top(modules[args.top])
    rtl_top = rtl_connections(args.rtl)
    units = {}
    for entry in args.unit:
        unit, instance, *params = entry.split(":")
        units[instance] = (unit, [tuple(p.split("=", 1)) for p in params if p])
    if set(units) != set(top.units):
        raise SystemExit(f"equnits: the top holds {sorted(top.units)}, the jobs name {sorted(units)}")
    for instance in units:
        if instance.split(".")[-1] not in rtl_top:
            raise SystemExit(f"equnits: instance {instance} is not in the RTL top")
    rtl = {instance: rtl_top[instance.split(".")[-1]] for instance in units}
    declared = {cell: unit_ports(modules[cell]) for cell, _ in top.units.values()}
    directions = {instance: reference_ports(Path(args.dir) / "plain" / f"{unit}.v")
                  for instance, (unit, _) in units.items()}

    # The unit output port behind each signal of the RTL top
    producer = {signal: (instance, port) for instance in units for port, signal in rtl[instance].items()
                if directions[instance].get(port, ("",))[0] == "output"}

    # What each root net carries: a top input bit or a unit output bit
    carries = {}
    for name, (kind, msb, lsb) in top.nets.items():
        if kind == "input":
            for net, bit in top_bits(name, msb, lsb):
                carries[net] = (name, bit)
    for instance, (cell, pins) in top.units.items():
        for pin, connection in pins.items():
            direction, pairs = port_bits(declared[cell], pin, connection, top.nets)
            if direction == "output":
                for (port, bit), net in pairs:
                    if net is not None:
                        carries[net] = (rtl[instance][port], bit)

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
        other = [p for p, s in rtl[instance].items() if s == got[0]]
        if not other:
            faults.append(f"{where} reads {'~' if inverted else ''}{got[0]}[{got[1]}], "
                          f"expected {signal}[{bit}], and {instance} has no port on it")
            return
        duties[instance][(port, bit)] = ((other[0], got[1]), inverted)

    for instance, (cell, pins) in sorted(top.units.items()):
        for pin, connection in pins.items():
            direction, pairs = port_bits(declared[cell], pin, connection, top.nets)
            if direction != "input" or pin.startswith("_port"):
                continue
            for (port, bit), net in pairs:
                if port in rtl[instance]:
                    expect(f"{instance}.{port}[{bit}]", net, rtl[instance][port], bit)
                else:
                    faults.append(f"{instance}.{port} is not connected in the RTL top")
    for name, (kind, msb, lsb) in sorted(top.nets.items()):
        if kind == "output":
            for net, bit in top_bits(name, msb, lsb):
                expect(f"output {name}[{bit}]", net, name, bit)

    # Bits that synthesis took for constants or for copies of another bit of
    # their producer. The reader's job drives them so, in the reference and
    # at the pins that the netlist kept, and the producer's proof covers it.
    assumed, present = {}, set(carries.values())
    for entry in args.assume:
        match = re.match(r"^(\w+)\[(\d+)(?::(\d+))?\]=(?:([01])|(\w+)\[(\d+)\])$", entry)
        if not match or match.group(1) not in producer:
            raise SystemExit(f"equnits: cannot read the assumption {entry}, or no unit drives it")
        signal, msb, lsb, value, other, other_bit = match.groups()
        instance, port = producer[signal]
        other_port = [p for p, s in rtl[instance].items() if s == other]
        if other and not other_port:
            raise SystemExit(f"equnits: {instance} does not drive {other}")
        for bit in span(int(msb), int(lsb or msb)):
            assumed[(signal, bit)] = f"1'b{value}" if value else (other, int(other_bit))
            if value:
                duties[instance].setdefault((port, bit), (value, False))
            elif (other, int(other_bit)) in present:
                duties[instance].setdefault((port, bit), ((other_port[0], int(other_bit)), False))
            else:
                # the netlist kept this bit and dropped the other
                duties[instance].setdefault((other_port[0], int(other_bit)), ((port, bit), False))

    lines = [f"wiring: {checked} port bits checked, {len(faults)} faults, "
             f"{sum(len(d) for d in duties.values())} left to the unit proofs"]
    lines += [f"fault: {line}" for line in faults]
    lines += [f"duty: {instance}.{port}[{bit}] equals {duty_text(*duty)}"
              for instance, items in sorted(duties.items()) for (port, bit), duty in sorted(items.items())]
    Path(args.dir, "glue.txt").write_text("\n".join(lines) + "\n")
    print(lines[0])
    for line in lines[1:11]:
        print("  " + line)

    analysis = (rtl, declared, directions, producer, carries, duties, assumed)
    by_unit = {unit: instance for instance, (unit, _) in units.items()}
    for job in args.job:
        name, _, names = job.partition("=")
        members = {by_unit[unit]: units[by_unit[unit]] for unit in names.split("+")}
        folder = Path(args.dir) / name
        (folder / "in").mkdir(parents=True, exist_ok=True)
        prepare_job(modules, top, analysis, name, members, folder)


# -----------------------------------------------------------------------------
# Jobs and runs
# -----------------------------------------------------------------------------
def write_job(args):
    """Writes the job file. The inputs lie in in/ below the folder in which the
    checker runs."""
    libraries = ", ".join(f"'{library}'" for library in args.lib)
    lines = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/net.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        f"liberty_files: [{libraries}]",
        "mode: replace",
        "golden_x: dont_care",
        "coarse_cells: true",
        "clock: ['clk']",
        "hints: ['in/stages']",
        f"budget_wall_s: {args.wall}",
        f"budget_rss_gb: {args.rss}",
        f"threads: {args.threads}",
        "report_json: report.json",
        "log_file: eqcheck.log",
        "trace_vcd: difference.vcd",
    ] + (["race: hold"] if args.race_hold else [])
    if args.reset:
        lines += [f"reset: {{{args.reset}: 0}}", "reset_cycles: 2"]
    Path(args.job).write_text("\n".join(lines) + "\n")


def run(args):
    """Runs one check in its folder and records its verdict. Only exit code 0
    is a pass."""
    folder = Path(args.dir)
    if not args.dir or not folder.is_dir():
        print(f"fail   {args.name:<16}       no job folder {args.dir}")
        return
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
    verdicts = re.findall(r"Verdict: (.*)", (folder / "run.log").read_text(errors="replace"))
    word = "pass" if code == 0 else "fail"
    detail = note or f"exit {code}" + (f": {verdicts[-1]}" if verdicts else "")
    status.write_text(f"{word} {seconds:.0f} {detail}\n")
    print(f"{word:<6} {args.name:<16} {seconds:7.0f} s  {detail[:160]}")


def summary(args):
    failed = 0
    for name in args.jobs:
        path = Path(args.dir) / name / "status"
        text = path.read_text().split(None, 2) if path.exists() else []
        if text and text[0] == "pass":
            print(f"pass   {name:<16} {text[1]:>6} s")
        else:
            failed += 1
            print(f"fail   {name:<16} " + (f"{text[1]:>6} s  {text[2].strip()[:160]}" if text else "no verdict"))
    path = Path(args.glue)
    lines = path.read_text().splitlines() if path.exists() else []
    wired = bool(lines) and " 0 faults," in lines[0]
    failed += not wired
    print(f"{'pass' if wired else 'fail':<6} {'top wiring':<16} " + (lines[0] if lines else "no report"))
    for line in [line for line in lines if line.startswith("fault")][:10]:
        print("       " + line)
    print(f"{len(args.jobs) + 1 - failed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(prog="equnits.py")
    steps = parser.add_subparsers(dest="step", required=True)

    step = steps.add_parser("prepare")
    for option in ("--netlist", "--top", "--dir", "--rtl"):
        step.add_argument(option, required=True)
    step.add_argument("--unit", action="append", required=True)
    step.add_argument("--job", action="append", required=True)
    step.add_argument("--assume", action="append", default=[])
    step.set_defaults(function=prepare)

    step = steps.add_parser("job")
    for option in ("--job", "--top", "--wall", "--rss", "--threads"):
        step.add_argument(option, required=True)
    step.add_argument("--lib", action="append", required=True)
    step.add_argument("--race-hold", action="store_true")
    step.add_argument("--reset")
    step.set_defaults(function=write_job)

    step = steps.add_parser("run")
    step.add_argument("--dir", required=True)
    step.add_argument("--name", required=True)
    step.add_argument("--timeout", type=float, required=True)
    step.add_argument("command", nargs=argparse.REMAINDER)
    step.set_defaults(function=run)

    step = steps.add_parser("summary")
    step.add_argument("--dir", required=True)
    step.add_argument("--glue", required=True)
    step.add_argument("jobs", nargs="*")
    step.set_defaults(function=summary)

    args = parser.parse_args()
    if args.step == "run" and args.command[:1] == ["--"]:
        args.command = args.command[1:]
    return args.function(args) or 0


if __name__ == "__main__":
    sys.exit(main())
