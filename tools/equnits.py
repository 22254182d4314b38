#!/usr/bin/env python3
# =============================================================================
# equnits.py  Unit jobs of the equivalence check and their verdicts
# =============================================================================

import argparse
import json
import re
from pathlib import Path

BUFFER = re.compile(r"sg13g2_(buf|dlygate\w*|inv)_\d+")
TIES = {"sg13g2_tiehi": ("L_HI", "1"), "sg13g2_tielo": ("L_LO", "0")}
RTL_INSTANCE = re.compile(r"^\s*(pag_\w+)\s*(?:#\s*\([^;]*?\)\s*)?(u_\w+)\s*\((.*?)\);", re.S | re.M)
RTL_PIN = re.compile(r"\.(\w+)\s*\(\s*(\w*)\s*\)")
ASSUME = re.compile(r"(\w+)\[(\d+)(?::(\d+))?\]=(?:([01])|(\w+)\[(\d+)\])")
MODULE = re.compile(r"^module\s+(\S+?)\s*\(.*?^endmodule\n", re.S | re.M)


def fail(text):
    raise SystemExit(f"equnits: {text}")


def escaped(name):
    return name if re.fullmatch(r"[A-Za-z_]\w*", name) else f"\\{name} "


def declare(kind, name, width):
    return f"  {kind} " + (f"[{width - 1}:0] " if width > 1 else "") + escaped(name) + ";"


# -----------------------------------------------------------------------------
# Netlist top, as gatesyn json writes it
# -----------------------------------------------------------------------------
class Netlist:
    def __init__(self, path, top):
        self.modules = json.loads(Path(path).read_text())["modules"]
        self.source, self.units, self.carries, self.outputs, self.added = {}, {}, {}, {}, {}
        for name, port in self.modules[top]["ports"].items():
            for bit, net in enumerate(port["bits"], port.get("offset", 0)):
                if port["direction"] == "input":
                    self.carries[net] = (name, bit)
                else:
                    self.outputs[(name, bit)] = net
        for name, cell in self.modules[top]["cells"].items():
            kind, pins = cell["type"], cell["connections"]
            if BUFFER.fullmatch(kind):
                self.source[pins.get("X", pins.get("Y"))[0]] = (pins["A"][0], "_inv_" in kind)
            elif kind in TIES:
                self.source[pins[TIES[kind][0]][0]] = (TIES[kind][1], False)
            elif "blackbox" not in self.modules.get(kind, {"attributes": {"blackbox": 1}})["attributes"]:
                self.units[name] = cell
            else:
                fail(f"cell {kind} {name} in the top is neither buffer, inverter, tie nor unit")

    def pins(self, instance):
        """Pins of a unit as (pin, direction, [((port, bit), net)]), lowest bit first."""
        for pin, nets in self.units[instance]["connections"].items():
            port = self.modules[self.units[instance]["type"]]["ports"][pin]
            split = re.fullmatch(r"(.+)\[(\d+)\]", pin)
            bits = [(split[1], int(split[2]))] if split and len(nets) == 1 else \
                [(pin, bit) for bit in range(port.get("offset", 0), port.get("offset", 0) + len(nets))]
            yield pin, port["direction"], list(zip(bits, nets))

    def root(self, net):
        """Follows buffers and inverters back: (net or constant, inverted)."""
        inverted, seen = False, set()
        while net in self.source and net not in seen:
            seen.add(net)
            net, flip = self.source[net]
            inverted ^= flip
        return (str(int(net) ^ inverted), False) if net in ("0", "1") else (net, inverted)


# -----------------------------------------------------------------------------
# Wiring of the top
# -----------------------------------------------------------------------------
def check_wiring(args, design):
    """Every unit input bit and top output bit must read, through buffers, the
    signal that the RTL top connects. A tie or another output of the producing
    unit becomes a duty of that unit's job, and so does each assumption."""
    netlist, rtl, producer = design["netlist"], design["rtl"], design["producer"]
    checked, faults, duties = [], [], {instance: {} for instance in rtl}

    def expect(where, net, signal, bit):
        checked.append(where)
        root, inverted = netlist.root(net)
        got = root if root in ("0", "1") else netlist.carries.get(root)
        if got == (signal, bit) and not inverted:
            return
        if signal not in producer:
            return faults.append(f"{where} reads {got or root}, expected the top input {signal}[{bit}]")
        instance, port = producer[signal]
        other = [p for p, s in rtl[instance].items() if got and s == got[0]]
        if got in ("0", "1"):
            duties[instance][(port, bit)] = (got, False)
        elif other:
            duties[instance][(port, bit)] = ((other[0], got[1]), inverted)
        else:
            faults.append(f"{where} reads {'~' if inverted else ''}{got or root}, "
                          f"expected {signal}[{bit}], and {instance} has no port on it")

    for instance in sorted(netlist.units):
        for pin, kind, bits in netlist.pins(instance):
            for (port, bit), net in bits if kind == "input" and not pin.startswith("_port") else []:
                if port in rtl[instance]:
                    expect(f"{instance}.{port}[{bit}]", net, rtl[instance][port], bit)
                else:
                    faults.append(f"{instance}.{port} is not connected in the RTL top")
    for (name, bit), net in sorted(netlist.outputs.items()):
        expect(f"output {name}[{bit}]", net, name, bit)

    # Bits that synthesis took for constants or for copies of another bit
    assumed, present = {}, set(netlist.carries.values())
    for entry in args.assume:
        match = ASSUME.fullmatch(entry)
        if not match or match[1] not in producer:
            fail(f"cannot read the assumption {entry}, or no unit drives it")
        signal, msb, lsb, value, other, other_bit = match.groups()
        instance, port = producer[signal]
        other_port = [p for p, s in rtl[instance].items() if s == other]
        if other and not other_port:
            fail(f"{instance} does not drive {other}")
        for bit in range(min(int(msb), int(lsb or msb)), max(int(msb), int(lsb or msb)) + 1):
            assumed[(signal, bit)] = f"1'b{value}" if value else (other, int(other_bit))
            if value:
                duties[instance].setdefault((port, bit), (value, False))
            elif (other, int(other_bit)) in present:
                duties[instance].setdefault((port, bit), ((other_port[0], int(other_bit)), False))
            else:
                # the netlist kept this bit and dropped the other
                duties[instance].setdefault((other_port[0], int(other_bit)), ((port, bit), False))

    lines = [f"wiring: {len(checked)} port bits checked, {len(faults)} faults, "
             f"{sum(len(d) for d in duties.values())} left to the unit proofs"]
    lines += [f"fault: {line}" for line in faults]
    lines += [f"duty: {instance}.{port}[{bit}] equals " + (source if source in ("0", "1") else
              f"{'~' if inverted else ''}{source[0]}[{source[1]}]") for instance, items in sorted(duties.items())
              for (port, bit), (source, inverted) in sorted(items.items())]
    Path(args.dir, "glue.txt").write_text("\n".join(lines) + "\n")
    print("\n  ".join(lines[:11]))
    return duties, assumed


# -----------------------------------------------------------------------------
# Job wrappers
# -----------------------------------------------------------------------------
def write_job(name, members, design, duties, assumed, folder, alone):
    """Writes both wrappers of one job. Their ports are the signals of the RTL
    top that enter the job and the output bits that the netlist keeps. Units in
    alone are taken in the reference from their netlist synthesized alone, as
    module eq_alone_<unit>, which carries no parameters."""
    netlist, rtl, units, ports = design["netlist"], design["rtl"], design["units"], design["ports"]
    signals = {rtl[i][p]: len(ports[units[i][0]][p]["bits"]) for i in members for p in ports[units[i][0]]}
    inside = {s for s in signals if design["producer"].get(s, ("",))[0] in members}
    for (signal, _), value in assumed.items():
        if signal in signals and signal not in inside and isinstance(value, tuple):
            instance, port = design["producer"][value[0]]
            signals.setdefault(value[0], len(ports[units[instance][0]][port]["bits"]))

    def bit_of(signal, bit, prefix=""):
        return prefix + (f"{signal}[{bit}]" if signals[signal] > 1 else signal)

    # Candidate: the netlist units wired as in its top, with the buffers left
    # out. A bit from outside the job is read as the signal of the RTL, since
    # where the netlist reads another net, the producer's job proves the two equal.
    assigns, wires, source_of, kept, expected_at, body = [], set(), {}, {}, {}, []

    def read(source, inverted):
        if inverted:
            wires.add(f"eq_inv{len(wires)}")
            assigns.append(f"  assign eq_inv{len(wires) - 1} = ~{source};")
        return f"eq_inv{len(wires) - 1}" if inverted else source

    def connect(net, expected):
        if expected and expected[0] not in inside:
            value = assumed.get(expected, expected)
            return value if isinstance(value, str) else bit_of(*value)
        root, inverted = netlist.root(net)
        if not expected and root in expected_at:
            signal, bit, inverted_there = expected_at[root]
            return read(bit_of(signal, bit), inverted != inverted_there)
        signal, bit = netlist.carries.get(root, (None, None))
        if root in ("0", "1"):
            return f"1'b{root}"
        if root in netlist.added:
            instance, pin = netlist.added[root]
            if instance not in members:
                fail(f"{name}: a unit reads the added output {instance}.{pin}, so {instance} must join the job")
            return read(f"n{root}", inverted)
        if signal not in signals:
            fail(f"{name}: a unit reads {signal or root}, which no member has as a port")
        return read(f"n{root}" if signal in inside else bit_of(signal, bit), inverted)

    for instance in members:
        for pin, kind, bits in netlist.pins(instance):
            for (port, bit), net in bits if kind == "input" and not pin.startswith("_port") else []:
                root, inverted = netlist.root(net)
                if rtl[instance][port] not in inside:
                    expected_at.setdefault(root, (rtl[instance][port], bit, inverted))
    for instance in members:
        connections = []
        for pin, kind, bits in netlist.pins(instance):
            nets = []
            for (port, bit), net in reversed(bits):
                if kind == "output":
                    nets.append(f"n{net}" if net not in ("x", "z") else f"eq_open{len(wires)}")
                    wires.add(nets[-1])
                    if not pin.startswith("_port"):
                        source_of[(rtl[instance][port], bit)] = nets[-1]
                        kept.setdefault(rtl[instance][port], set()).add(bit)
                else:
                    nets.append(connect(net, None if pin.startswith("_port") else (rtl[instance][port], bit)))
            connections.append(f"    .{escaped(pin)}({{{', '.join(nets)}}})")
        body.append(f"  {netlist.units[instance]['type']} {escaped('u.' + instance)} (\n" +
                    ",\n".join(connections) + "\n  );")

    def net_of(signal, bit):
        if signal in inside and (signal, bit) not in source_of:
            fail(f"{name}: {signal}[{bit}] has no net in the netlist")
        return source_of[(signal, bit)] if signal in inside else bit_of(signal, bit)

    # Outputs as (port, width, candidate bits, reference bits). A signal between
    # two members that no other unit and no top output reads is not compared,
    # since synthesis may change it where its reader ignores it.
    outputs, top_outputs = [], {signal for signal, _ in netlist.outputs}
    for signal in sorted(kept):
        readers = design["readers"].get(signal)
        if readers and readers <= set(members) and signal not in top_outputs:
            continue
        full = len(kept[signal]) == signals[signal]
        for group in [sorted(kept[signal], reverse=True)] if full else [[bit] for bit in sorted(kept[signal])]:
            outputs.append((signal if full else f"{signal}[{group[0]}]", len(group), [net_of(signal, b) for b in group],
                            [bit_of(signal, b, "eqs_") for b in group]))
    for instance in members:
        for (port, bit), (source, inverted) in sorted(duties[instance].items()):
            source = f"1'b{source}" if source in ("0", "1") else net_of(rtl[instance][source[0]], source[1])
            outputs.append((f"eq_duty{len(outputs)}", 1, [("~" if inverted else "") + source],
                            [bit_of(rtl[instance][port], bit, "eqs_")]))
    assigns += [f"  assign {escaped(port)} = {{{', '.join(bits)}}};" for port, _, bits, _ in outputs]

    inputs = sorted(set(signals) - inside)
    head = [f"module eq_{name}({', '.join(escaped(p) for p in inputs + [o[0] for o in outputs])});"]
    head += [declare("input", port, signals[port]) for port in inputs]
    head += [declare("output", port, width) for port, width, _, _ in outputs]
    modules, needed = [], [netlist.units[i]["type"] for i in members]
    while needed:
        module = needed.pop()
        if module not in modules:
            modules.append(module)
            needed += [cell["type"] for cell in netlist.modules[module]["cells"].values()]
    text = "".join(design["text"][m] for m in modules if m in design["text"])
    text += "\n".join(head + [f"  wire {escaped(w)};" for w in sorted(wires)] + assigns + body + ["endmodule"])
    (folder / "in" / "net.v").write_text(text + "\n")

    # Reference: the RTL units wired as in the RTL top, with the assumptions
    fixed = sorted({s for s, _ in assumed if s in signals and s not in inside})
    reference = head + [declare("wire", f"eqs_{s}", signals[s]) for s in sorted(inside)]
    for signal in fixed:
        values = [assumed.get((signal, bit), (signal, bit)) for bit in reversed(range(signals[signal]))]
        values = [v if isinstance(v, str) else bit_of(*v, "eqs_" if v[0] in inside else "") for v in values]
        reference += [declare("wire", f"eqa_{signal}", signals[signal]),
                      f"  assign eqa_{signal} = {{{', '.join(values)}}};"]
    for instance in members:
        unit, parameters = units[instance]
        parameters = "" if unit in alone else ", ".join(f".{key}({value})" for key, value in parameters)
        connections = [f"    .{p}({'eqs_' if s in inside else 'eqa_' if s in fixed else ''}{s})"
                       for p, s in rtl[instance].items() if p in ports[unit]]
        reference.append(f"  {'eq_alone_' + unit if unit in alone else unit} " +
                         (f"#({parameters}) " if parameters else "") +
                         f"{escaped('u.' + instance)} (\n" + ",\n".join(connections) + "\n  );")
    reference += [f"  assign {escaped(port)} = {{{', '.join(bits)}}};" for port, _, _, bits in outputs]
    (folder / "wrapper.sv").write_text("\n".join(reference + ["endmodule"]) + "\n")
    duty_count = sum(port.startswith("eq_duty") for port, *_ in outputs)
    print(f"{name}: {len(inputs)} input signals, {sum(o[1] for o in outputs) - duty_count} output bits, "
          f"{duty_count} duties")


def prepare(args):
    """Checks the wiring of the top and writes the wrappers of each job."""
    netlist = Netlist(args.json, args.top)
    ports = {name: module["ports"] for name, module in json.loads(Path(args.ports).read_text())["modules"].items()}
    rtl_text = re.sub(r"//[^\n]*", "", Path(args.rtl).read_text())
    rtl_top = {instance: dict(RTL_PIN.findall(body)) for _, instance, body in RTL_INSTANCE.findall(rtl_text)}
    units = {entry.split(":")[1]: (entry.split(":")[0], [tuple(p.split("=", 1)) for p in entry.split(":")[2:]])
             for entry in args.unit}
    if set(units) != set(netlist.units):
        fail(f"the top holds {sorted(netlist.units)}, the jobs name {sorted(units)}")
    rtl, producer, readers = {instance: rtl_top.get(instance.split(".")[-1], {}) for instance in units}, {}, {}
    for instance, (unit, _) in units.items():
        for port, info in ports[unit].items():
            signal = rtl[instance].get(port) or fail(f"{instance}.{port} is not connected in the RTL top")
            if info["direction"] == "output":
                producer[signal] = (instance, port)
            else:
                readers.setdefault(signal, set()).add(instance)
    for instance in netlist.units:
        for pin, kind, bits in netlist.pins(instance):
            for (port, bit), net in bits if kind == "output" else []:
                if pin.startswith("_port"):
                    netlist.added[net] = (instance, pin)
                else:
                    netlist.carries[net] = (rtl[instance][port], bit)
    design = {"netlist": netlist, "rtl": rtl, "units": units, "ports": ports, "producer": producer,
              "readers": readers, "text": {m[1]: m[0] for m in MODULE.finditer(Path(args.netlist).read_text())}}
    duties, assumed = check_wiring(args, design)
    by_unit = {unit: instance for instance, (unit, _) in units.items()}
    for job in args.job:
        name, _, names = job.partition("=")
        (Path(args.dir) / name / "in").mkdir(parents=True, exist_ok=True)
        write_job(name, [by_unit[u] for u in names.split("+")], design, duties, assumed, Path(args.dir) / name,
                  set(args.alone))


if __name__ == "__main__":
    parser = argparse.ArgumentParser(prog="equnits.py")
    for option in ("--netlist", "--json", "--ports", "--top", "--dir", "--rtl"):
        parser.add_argument(option, required=True)
    for option in ("--unit", "--job", "--assume", "--alone"):
        parser.add_argument(option, action="append", default=[])
    prepare(parser.parse_args())
