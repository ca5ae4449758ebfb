#!/usr/bin/env python3

import argparse
import gzip
import os
import re
import subprocess
import sys
from pathlib import Path

GROUP_FORM = re.compile(r'(\w+)\s*\(([^)]*)\)\s*\{|(\})|(\w+)\s*:\s*("[^"]*"|[^;{}]*?)\s*;')
COMMENT_FORM = re.compile(r"/\*.*?\*/", re.S)
PORT_FORM = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;")
PIN_FORM = re.compile(r"^(.*)\[(\d+)\]$")
COMBINATIONAL = {"combinational", "combinational_rise", "combinational_fall", "three_state_enable",
                 "three_state_disable", "three_state_enable_rise", "three_state_enable_fall",
                 "three_state_disable_rise", "three_state_disable_fall"}
ASYNC_PINS = {"RESETN", "SETN"}
CONSTANTS = {"$false": "1'b0", "$true": "1'b1", "$undef": None}


# LIBERTY
class Cell:
    """Pin directions, bus ranges, combinational arcs and checked pins of a library cell."""

    def __init__(self):
        self.direction = {}
        self.bus = {}
        self.arcs = {}
        self.clocks = set()
        self.checked = set()
        self.sequential = False


def read_liberty(path):
    opener = gzip.open if str(path).endswith(".gz") else open
    with opener(path, "rt") as text:
        content = COMMENT_FORM.sub("", text.read())
    types, cells = {}, {}
    stack = []
    for match in GROUP_FORM.finditer(content):
        group, argument, close, key, value = match.groups()
        if group:
            stack.append([group, argument.strip().strip('"'), {}])
            continue
        if key:
            if stack:
                stack[-1][2][key] = value.strip().strip('"')
            continue
        group, argument, fields = stack.pop()
        parent = stack[-1] if stack else None
        if group == "type":
            types[argument] = (int(fields["bit_from"]), int(fields["bit_to"]))
        elif group == "timing" and parent is not None:
            parent[2].setdefault("_timing", []).append(fields)
        elif group in ("pin", "bus") and parent is not None and parent[0] == "cell":
            parent[2].setdefault("_pins", []).append((group, argument, fields))
        elif group in ("ff", "latch", "memory") and parent is not None:
            parent[2]["_sequential"] = True
        elif group == "cell":
            cell = Cell()
            cell.sequential = fields.get("_sequential", False)
            for kind, name, pin in fields.get("_pins", []):
                cell.direction[name] = pin.get("direction", "input")
                if kind == "bus":
                    cell.bus[name] = types[pin["bus_type"]]
                if pin.get("clock") == "true":
                    cell.clocks.add(name)
                for timing in pin.get("_timing", []):
                    kind_of = timing.get("timing_type", "combinational")
                    related = timing.get("related_pin", "").split()
                    if kind_of in COMBINATIONAL:
                        cell.arcs.setdefault(name, set()).update(related)
                    elif kind_of.endswith("_edge"):
                        cell.sequential = True
                        cell.clocks.update(related)
                    elif kind_of.startswith(("setup_", "hold_")):
                        cell.clocks.update(related)
                        cell.checked.add(name)
            cells[argument] = cell
    return cells


# NETLIST
class Netlist:
    """A flat BLIF netlist, its nets numbered and its aliases joined."""

    def __init__(self, path):
        self.inputs, self.outputs = [], []
        self.cells = []
        self.names = {}
        self.parent = []
        aliases = []
        with open(path) as text:
            lines = iter(text)
            for line in lines:
                while line.rstrip().endswith("\\"):
                    line = line.rstrip()[:-1] + next(lines)
                words = line.split()
                if not words:
                    continue
                if words[0] == ".inputs":
                    self.inputs += [self.net(word) for word in words[1:]]
                elif words[0] == ".outputs":
                    self.outputs += [self.net(word) for word in words[1:]]
                elif words[0] == ".subckt":
                    pins = [word.split("=", 1) for word in words[2:]]
                    self.cells.append([words[1], None, [(pin, self.net(net)) for pin, net in pins]])
                elif words[0] == ".cname":
                    self.cells[-1][1] = line.split(None, 1)[1].rstrip("\n")
                elif words[0] == ".conn":
                    aliases.append((self.net(words[1]), self.net(words[2])))
                elif words[0] == ".names":
                    if len(words) != 2 or words[1] not in CONSTANTS:
                        raise ValueError(f"{path}: logic outside cells: {line.strip()}")
                    self.net(words[1])
                elif words[0] in (".model", ".end") or words[0].startswith(("#", "1", "0")):
                    continue
                else:
                    raise ValueError(f"{path}: unparsed line: {line.strip()}")
        for first, second in aliases:
            self.join(first, second)

    def net(self, name):
        number = self.names.get(name)
        if number is None:
            number = self.names[name] = len(self.parent)
            self.parent.append(number)
        return number

    def root(self, net):
        while self.parent[net] != net:
            self.parent[net] = self.parent[self.parent[net]]
            net = self.parent[net]
        return net

    def join(self, first, second):
        first, second = self.root(first), self.root(second)
        if first != second:
            self.parent[max(first, second)] = min(first, second)


def pin_base(pin):
    match = PIN_FORM.match(pin)
    return (match.group(1), int(match.group(2))) if match else (pin, None)


# INTERFACE LOGIC
def interface_cells(netlist, library, clock_nets):
    """Cells of every path that touches a port, with the full load of each of its nets.

    The forward cone runs from each port through combinational arcs to the endpoints. The
    backward cone runs from each output port, and from every arc input of a cell in the forward
    cone, back to the start points. The second source is needed because a gate's output slew is
    the worst over its inputs, so a path into the side input of such a gate sees the port's slew.
    Every load of a net in either cone is kept, and a kept cell connects only its pins on those
    nets and the clock."""
    drivers, sinks = {}, {}
    for index, (kind, name, pins) in enumerate(netlist.cells):
        cell = library.get(kind)
        if cell is None:
            raise ValueError(f"cell {name} of type {kind} is in no library")
        for pin, net in pins:
            base = pin_base(pin)[0]
            direction = cell.direction.get(base, cell.direction.get(pin))
            if direction is None:
                raise ValueError(f"cell {name}: no pin {pin} on {kind}")
            net = netlist.root(net)
            if direction == "input":
                sinks.setdefault(net, []).append((index, pin))
            else:
                drivers.setdefault(net, []).append((index, pin))

    def arc_inputs(index):
        kind, _, pins = netlist.cells[index]
        related = set().union(*library[kind].arcs.values()) if library[kind].arcs else set()
        return [(pin, netlist.root(net)) for pin, net in pins if pin_base(pin)[0] in related]

    def arc_outputs(index, pin):
        kind, _, pins = netlist.cells[index]
        arcs = library[kind].arcs
        base = pin_base(pin)[0]
        return [netlist.root(net) for out, net in pins if base in arcs.get(pin_base(out)[0], ())]

    # Ports. A port that reaches only asynchronous set and clear pins carries no timed path,
    # because the SDC cuts every path to those pins, and its loads are left out.
    outputs = {netlist.root(net) for net in netlist.outputs}
    ports = {netlist.root(net) for net in netlist.inputs} | outputs
    ports -= clock_nets
    boundary, cut = set(), set()
    for net in ports:
        loads = sinks.get(net, ())
        asynchronous = all(pin_base(pin)[0] in ASYNC_PINS for _, pin in loads)
        if loads and asynchronous and net not in drivers and net not in outputs:
            cut.add(net)
        else:
            boundary.add(net)

    # Forward cone
    forward, pending, passed = set(), list(boundary), set()
    while pending:
        net = pending.pop()
        if net in forward:
            continue
        forward.add(net)
        for index, pin in sinks.get(net, ()):
            driven = arc_outputs(index, pin)
            if driven:
                passed.add(index)
            pending += [out for out in driven if out not in forward]

    # Backward cone
    pending = list(outputs - clock_nets)
    for index in passed:
        pending += [net for _, net in arc_inputs(index)]
    backward = set()
    while pending:
        net = pending.pop()
        if net in backward or net in clock_nets:
            continue
        backward.add(net)
        for index, pin in drivers.get(net, ()):
            pending += [into for into in arc_to(netlist, library, index, pin) if into not in backward]

    exact = forward | backward
    kept = set()
    for net in exact:
        kept.update(index for index, _ in drivers.get(net, ()))
        kept.update(index for index, _ in sinks.get(net, ()))
    return kept, exact, cut


def arc_to(netlist, library, index, pin):
    kind, _, pins = netlist.cells[index]
    related = library[kind].arcs.get(pin_base(pin)[0], ())
    return [netlist.root(net) for into, net in pins if pin_base(into)[0] in related]


def escape(name):
    return name if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_$]*", name) else f"\\{name} "


def read_ports(path, top):
    """Port names and ranges of the top module, in order."""
    ports, inside = [], False
    with open(path) as text:
        for line in text:
            if line.startswith("module "):
                inside = line[len("module "):].split("(")[0].strip() == escape(top).strip()
            elif inside:
                match = PORT_FORM.match(line)
                if match:
                    direction, high, low, name = match.groups()
                    ports.append((direction, name, (int(high), int(low)) if high else None))
                elif line.startswith("endmodule"):
                    break
    if not ports:
        raise ValueError(f"{path}: no ports of module {top}")
    return ports


# VERILOG
def write_verilog(path, top, ports, netlist, library, kept, exact, clock_nets):
    """A flat module of the kept cells. A checked input left open is tied low, so that OpenSTA
    does not list it as an unconstrained endpoint."""
    roots = {}
    for name, number in netlist.names.items():
        roots.setdefault(netlist.root(number), []).append(name)

    port_bits = {}
    for direction, name, span in ports:
        if span is None:
            port_bits[name] = (direction, name)
        else:
            high, low = span
            for bit in range(min(high, low), max(high, low) + 1):
                port_bits[f"{name}[{bit}]"] = (direction, f"{name}[{bit}]")

    # Net names: an input port bit or a constant names its net, then an output port bit.
    names, assigns = {}, []
    for root in exact | clock_nets:
        members = roots[root]
        inputs = [port_bits[m][1] for m in members if m in port_bits and port_bits[m][0] == "input"]
        outputs = [port_bits[m][1] for m in members if m in port_bits and port_bits[m][0] == "output"]
        constants = [CONSTANTS[m] for m in members if m in CONSTANTS]
        if len(inputs) + len(constants) > 1:
            raise ValueError(f"net {members[0]} joins {inputs + constants}")
        if inputs or constants:
            names[root] = (inputs + constants)[0]
        elif outputs:
            names[root] = outputs[0]
            outputs = outputs[1:]
        else:
            names[root] = f"n{root}"
        assigns += [(bit, names[root]) for bit in outputs if names[root] is not None]
    for root, members in roots.items():
        if root not in names:
            constants = [CONSTANTS[m] for m in members if m in CONSTANTS]
            if constants:
                names[root] = constants[0]

    spare = 0
    lines = []
    for index in sorted(kept):
        kind, name, pins = netlist.cells[index]
        cell = library[kind]
        buses, connections = {}, []
        for pin, net in pins:
            base, bit = pin_base(pin)
            root = netlist.root(net)
            value = names.get(root) if (root in exact or root in clock_nets or
                                        names.get(root, "").startswith("1'")) else None
            if value is None and base in cell.checked:
                value = "1'b0"
            if base in cell.bus:
                buses.setdefault(base, {})[bit] = value
            elif value is not None:
                connections.append(f".{pin}({value})")
        for base, bits in buses.items():
            if all(value is None for value in bits.values()):
                continue
            high, low = cell.bus[base]
            step = -1 if high >= low else 1
            parts = []
            for bit in range(high, low + step, step):
                if bits.get(bit) is None:
                    parts.append(f"u{spare}")
                    spare += 1
                else:
                    parts.append(bits[bit])
            connections.append(f".{base}({{{', '.join(parts)}}})")
        lines.append(f"  {kind} {escape(name or f'cell{index}')} ({', '.join(connections)});\n")

    with open(path, "w") as out:
        out.write(f"module {escape(top)}({', '.join(name for _, name, _ in ports)});\n")
        for direction, name, span in ports:
            width = f"[{span[0]}:{span[1]}] " if span else ""
            out.write(f"  {direction} {width}{name};\n")
        internal = sorted(name for name in names.values()
                          if name and name.startswith("n") and name[1:].isdigit())
        for start in range(0, len(internal), 20):
            out.write(f"  wire {', '.join(internal[start:start + 20])};\n")
        for start in range(0, spare, 20):
            out.write(f"  wire {', '.join(f'u{k}' for k in range(start, min(spare, start + 20)))};\n")
        for bit, value in assigns:
            out.write(f"  assign {bit} = {value};\n")
        out.writelines(lines)
        out.write("endmodule\n")


# RUNS
def flat_netlist(netlist, top, libs, work):
    blif = work / f"{top}.blif"
    script = work / f"{top}.ys"
    script.write_text("".join(f"read_liberty -lib {lib}\n" for lib in libs) +
                      f"read_verilog {netlist}\n"
                      f"hierarchy -top {escape(top).strip()}\n"
                      "setattr -mod -unset keep_hierarchy *\n"
                      "flatten -noscopeinfo -separator /\n"
                      f"write_blif -conn -cname {blif}\n")
    result = subprocess.run(["yosys", "-q", "-l", str(work / f"{top}.yosys.log"), str(script)],
                            capture_output=True, text=True)
    if result.returncode != 0:
        raise ValueError(f"yosys on {netlist}: {result.stderr.strip()[-2000:]}")
    return blif


def interface_model(netlist_path, top, module, out, library, libs):
    blif = flat_netlist(netlist_path, top, libs, out.parent.parent / "work")
    netlist = Netlist(blif)
    clock = netlist.names.get("clk")
    clock_nets = {netlist.root(clock)} if clock is not None else set()
    kept, exact, cut = interface_cells(netlist, library, clock_nets)
    write_verilog(out, module, read_ports(netlist_path, top), netlist, library, kept, exact,
                  clock_nets)
    blif.unlink()
    names = {}
    for name, number in netlist.names.items():
        names.setdefault(netlist.root(number), []).append(name)
    cut_names = sorted(min(names[net], key=lambda name: ("/" in name, name)) for net in cut)
    return len(netlist.cells), len(kept), cut_names


def timing_model(netlist_path, top, out, libs, slew):
    environment = {"EMB_LIBS": " ".join(str(lib) for lib in libs), "EMB_NETLIST": str(netlist_path),
                   "EMB_TOP": top, "EMB_MODEL": str(out), "EMB_MODEL_SLEW": f"{slew:g}"}
    log = out.parent.parent / "work" / f"{top}.etm.log"
    with open(log, "w") as text:
        result = subprocess.run(["sta", "-no_init", "-no_splash", "-exit",
                                 str(Path(__file__).resolve().parent / "top_etm.tcl")],
                                stdout=text, stderr=subprocess.STDOUT,
                                env={**os.environ, **environment})
    if result.returncode != 0 or not out.is_file():
        raise ValueError(f"write_timing_model on {netlist_path} failed, see {log}")


def main():
    parser = argparse.ArgumentParser(
        description="Replace the unit netlists of an assembled run by their interface logic, or "
                    "by extracted timing models.")
    parser.add_argument("--dir", required=True, type=Path, help="build/sta_top_model/<build>")
    parser.add_argument("--models", default="", help="units replaced by timing models")
    parser.add_argument("--exact", default="", help="instances of a modelled unit kept exact")
    parser.add_argument("--model-slew", type=float, default=0.0, help="input slew of the models (ps)")
    parser.add_argument("libs", nargs="+", type=Path)
    args = parser.parse_args()
    models = args.models.split()
    exact = args.exact.split()

    try:
        library = {}
        for lib in args.libs:
            library.update(read_liberty(lib))
        netlists = [Path(line) for line in (args.dir / "netlists.txt").read_text().split()]
        (args.dir / "work").mkdir(exist_ok=True)
        kept_netlists, model_lines, rows = [], [], []
        for path in netlists:
            unit = path.stem
            top = f"{unit}__{unit}"
            if unit == "emb_top":
                kept_netlists.append(path)
                continue
            if unit in models:
                model = args.dir / "models" / f"{unit}.lib"
                model.parent.mkdir(exist_ok=True)
                timing_model(path, top, model, args.libs, args.model_slew)
                model_lines.append(f"{top} {model}")
                rows.append(f"{unit} model {model}")
                if exact:
                    ilm = path.with_name(f"{unit}_exact.v")
                    cells, kept, cut = interface_model(path, top, f"{top}_exact", ilm, library,
                                                       args.libs)
                    kept_netlists.append(ilm)
                    rows.append(f"{unit} exact {cells} {kept} {' '.join(cut) or '-'}")
                    check_reset(unit, cut)
                    patch_instances(args.dir / "netlists" / "emb_top.v", top, exact)
                path.unlink()
                continue
            cells, kept, cut = interface_model(path, top, top, path.with_suffix(".ilm.v"), library,
                                               args.libs)
            path.with_suffix(".ilm.v").replace(path)
            kept_netlists.append(path)
            rows.append(f"{unit} interface {cells} {kept} {' '.join(cut) or '-'}")
            check_reset(unit, cut)
    except (ValueError, OSError, KeyError) as error:
        print(f"FAIL {error}", file=sys.stderr)
        return 1

    (args.dir / "netlists.txt").write_text("".join(f"{path}\n" for path in kept_netlists))
    (args.dir / "models.txt").write_text("".join(f"{line}\n" for line in model_lines))
    (args.dir / "abstracts.txt").write_text("".join(f"{row}\n" for row in rows))
    for row in rows:
        print(row)
    return 0


def check_reset(unit, cut):
    """The reset of every unit reaches only set and clear pins. A unit whose reset reached a data
    pin would need the reset loads of every other unit for its path, so the run stops."""
    if "rst_n" not in cut:
        raise ValueError(f"rst_n of {unit} reaches a data pin, so the interface logic of the "
                         "other units would lack its loads")


def patch_instances(glue, module, instances):
    """Point the named instances of a modelled unit at its exact interface netlist."""
    lines = glue.read_text().splitlines(keepends=True)
    found = set()
    for number, line in enumerate(lines):
        for instance in instances:
            if line.startswith(f"  {escape(module)} {escape(instance)}"):
                lines[number] = line.replace(f"  {escape(module)} ", f"  {escape(module + '_exact')} ", 1)
                found.add(instance)
    missing = set(instances) - found
    if missing:
        raise ValueError(f"{glue}: no instance {', '.join(sorted(missing))} of {module}")
    glue.write_text("".join(lines))


if __name__ == "__main__":
    sys.exit(main())
