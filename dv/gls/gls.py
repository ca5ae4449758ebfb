#!/usr/bin/env python3
import argparse
import os
import re
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
NETLIST = "results/asap7/{unit}/base/1_2_yosys.v"
PORT_RE = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s*)?(\S+?)\s*;")
ICARUS_TIMEOUT = 4 * 3600


# NETLIST PARSING
def first_name(text):
    text = text.lstrip()
    if text.startswith("\\"):
        return text.split(None, 1)[0]
    match = re.match(r"[A-Za-z_][\w$]*", text)
    return match.group(0) if match else ""


def read_modules(path):
    names = []
    top = None
    attributes = ""
    with open(path) as f:
        for line in f:
            if line.startswith("(*"):
                attributes += line
                continue
            if line.startswith("module "):
                name = first_name(line[len("module "):])
                names.append(name)
                if re.search(r"\btop\s*=\s*1\b", attributes):
                    top = name
            attributes = ""
    return names, top


def read_ports(path, top):
    found = []
    inside = False
    with open(path) as f:
        for line in f:
            if line.startswith("module "):
                inside = first_name(line[len("module "):]) == top
                continue
            if not inside:
                continue
            if line.startswith("endmodule"):
                break
            match = PORT_RE.match(line)
            if match:
                kind, msb, lsb, name = match.groups()
                width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
                found.append((kind, name, width))
    return found


def run_folder(folder):
    unit = os.path.basename(os.path.normpath(folder))
    netlist = os.path.join(folder, NETLIST.format(unit=unit))
    commit_file = os.path.join(folder, "rtl_commit.txt")
    commit = open(commit_file).read().strip() if os.path.isfile(commit_file) else "unknown"
    return unit, netlist, commit


# MODULE PREFIX
def plain(name):
    return re.sub(r"\W", "_", name.lstrip("\\"))


def prefix_netlist(netlist, unit, out_path, rtl=None, copies=None):
    names, top = read_modules(netlist)
    if top != unit:
        raise RuntimeError(f"the top module of {netlist} is {top}, not {unit}")
    renamed = {name: f"{unit}__{plain(name)}" for name in names if name != top}
    if len(set(renamed.values()) | {top}) != len(renamed) + 1:
        raise RuntimeError(f"two module names of {netlist} map to one")

    # The RTL defaults are declared on the kept top, so that an instance that sets them binds.
    parameters = []
    if rtl:
        with open(rtl) as f:
            parameters = re.findall(r"^\s*parameter\s+(\w+)\s*=\s*([^;]+);", f.read(), re.M)

    os.makedirs(os.path.dirname(out_path), exist_ok=True)
    with open(netlist) as source, open(out_path + ".tmp", "w") as out:
        header = False
        for line in source:
            if line.startswith("module "):
                name = first_name(line[len("module "):])
                rest = line[len("module ") + len(name):]
                line = "module " + renamed.get(name, name) + " " + rest.lstrip()
                header = name == top and bool(parameters)
            elif header and ");" in line:
                out.write(line)
                line = parameter_lines(top, parameters)
                header = False
            else:
                name = first_name(line)
                target = renamed.get(name) or (copies.instance(name) if copies else None)
                if target:
                    start = line.index(name)
                    line = line[:start] + target + " " + line[start + len(name):].lstrip()
            out.write(line)
    os.replace(out_path + ".tmp", out_path)
    return len(renamed), [name for name, _ in parameters]


def parameter_lines(top, parameters):
    # A parameter other than the synthesized default stops the run at time 0.
    lines = [f"  parameter {name} = {value.strip()};\n" for name, value in parameters]
    differs = " || ".join(f"{name} != {value.strip()}" for name, value in parameters)
    lines += [f"  initial if ({differs}) begin\n",
              f"    $display(\"FAIL netlist {top} holds only its default parameters\");\n",
              "    $finish;\n",
              "  end\n"]
    return "".join(lines)


# CELL COPIES
# Verilator's inlining time grows with the square of the instances of one module, so every block
# of COPY_SIZE instances of a cell gets its own copy of the cell's model, renamed and unchanged.
COPY_SIZE = 1000
CELL_RE = re.compile(r"^module\s+(\w+)\b(.*?^endmodule\b)", re.M | re.S)


class CellCopies:
    def __init__(self, cell_files):
        self.text = {}
        for path in cell_files:
            with open(path) as f:
                for match in CELL_RE.finditer(f.read()):
                    self.text[match.group(1)] = match.group(2)
        self.count = {}

    def instance(self, name):
        if name not in self.text:
            return None
        index = self.count.get(name, 0)
        self.count[name] = index + 1
        block = index // COPY_SIZE
        return f"{name}__copy{block}" if block else name

    def write(self, path):
        modules = 0
        with open(path, "w") as out:
            out.write("`timescale 1ns/10ps\n")
            for name in sorted(self.count):
                for block in range(1, (self.count[name] - 1) // COPY_SIZE + 1):
                    out.write(f"module {name}__copy{block}{self.text[name]}\n")
                    modules += 1
        return modules


def top_command(args):
    failed = 0
    replaced = []
    os.makedirs(args.out, exist_ok=True)
    copies = CellCopies(args.cells)
    for folder in args.runs:
        unit, netlist, commit = run_folder(folder)
        if not os.path.isfile(netlist):
            print(f"FAIL prefix {unit}: no netlist at {netlist}")
            failed += 1
            continue
        out_path = os.path.join(args.out, unit + ".v")
        try:
            count, parameters = prefix_netlist(netlist, unit, out_path,
                                               os.path.join(ROOT, "rtl", "units", unit + ".v"), copies)
        except (RuntimeError, OSError) as error:
            print(f"FAIL prefix {unit}: {error}")
            failed += 1
            continue
        replaced.append((unit, out_path))
        print(f"prefix {unit}: RTL {commit}, {count} modules renamed"
              + (f", parameters {', '.join(parameters)} declared" if parameters else ""))
    if failed:
        return 1
    copy_path = os.path.abspath(os.path.join(args.out, "cell_copies.v"))
    print(f"cells: {sum(copies.count.values())} instances of {len(copies.count)} cells, "
          f"{copies.write(copy_path)} copies of their models")

    # The RTL file list without the replaced units, then their netlists and the cell models.
    drop = {f"rtl/units/{unit}.v" for unit, _ in replaced}
    with open(args.rtl_flist) as f:
        rtl = [line.strip() for line in f if line.strip() and line.strip() not in drop]
    kept = [unit for unit in args.units if unit not in {name for name, _ in replaced}]
    with open(os.path.join(args.out, "top.f"), "w") as f:
        f.write("+define+EMB_MACROS\n")
        # A test that reads inside a unit checks for its define and fails when the unit is a netlist.
        f.write("".join(f"+define+EMB_NETLIST_{unit[len('emb_'):].upper()}\n" for unit, _ in replaced))
        f.write("".join(line + "\n" for line in rtl))
        f.write("".join(os.path.abspath(path) + "\n" for _, path in replaced))
        f.write("".join(path + "\n" for path in args.cells + [copy_path] + args.models))
    print(f"netlists: {' '.join(unit for unit, _ in replaced)}")
    print(f"RTL: {' '.join(kept) if kept else 'none of the units'}, with emb_top, emb_ctl and emb_rst_sync")
    return 0


# RESET FROM X
def classify(port_list):
    outputs = [(name, width) for kind, name, width in port_list if kind == "output"]
    valids = {name[:-len("valid")]: (name, width) for name, width in outputs
              if name.endswith("valid") and len(name) > len("valid")}
    control = []
    payload = []
    for name, width in outputs:
        owner = None
        if not name.endswith(("valid", "ready")):
            for start in sorted(valids, key=len, reverse=True):
                if name.startswith(start):
                    owner = valids[start]
                    break
        if owner:
            payload.append((name, width) + owner)
        else:
            control.append((name, width))
    return control, payload


def reset_bench(top, port_list, reset_cycles, init_cycles, idle_cycles):
    control, payload = classify(port_list)
    inputs = [(name, width) for kind, name, width in port_list if kind == "input"]
    names = {name for name, _ in inputs}
    for needed in ("clk", "rst_n"):
        if needed not in names:
            raise RuntimeError(f"{top} has no {needed} input")
    if any(kind == "inout" for kind, _, _ in port_list):
        raise RuntimeError(f"{top} has an inout port")

    def vector(width):
        return f"[{width - 1}:0] " if width > 1 else ""

    lines = ["`timescale 1ns / 1ps", "module gls_reset_tb;", ""]
    lines += [f"  reg {vector(width)}{name};" for name, width in inputs]
    lines += [f"  wire {vector(width)}{name};" for kind, name, width in port_list if kind == "output"]
    lines += ["  integer cycle;", "  integer unknown;", "  integer failures;", ""]
    lines += [f"  {top} dut ("]
    lines += [f"      .{name}({name})," for _, name, _ in port_list]
    lines[-1] = lines[-1].rstrip(",")
    lines += ["  );", "", "  always #1.25 clk = !clk;", ""]

    # Each output is reported once, at the first cycle it is unknown.
    lines += ["  reg [%d:0] seen;" % (len(control) + len(payload) - 1), ""]
    lines += ["  task report;", "    input integer index;", "    input [8*64-1:0] name;",
              "    begin", "      failures = failures + 1;",
              "      if (!seen[index]) $display(\"X %0s at cycle %0d after reset\", name, cycle);",
              "      seen[index] = 1'b1;", "    end", "  endtask", ""]
    lines += ["  task check;", "    begin"]
    for index, (name, width) in enumerate(control):
        lines.append(f"      if (^{name} === 1'bx) report({index}, \"{name}\");")
    for index, (name, width, valid, lanes) in enumerate(payload, len(control)):
        if lanes > 1 and width % lanes == 0:
            part = width // lanes
            for lane in range(lanes):
                lines.append(f"      if ({valid}[{lane}] === 1'b1 && ^{name}[{lane * part + part - 1}:{lane * part}]"
                             f" === 1'bx) report({index}, \"{name}\");")
        elif lanes > 1:
            lines.append(f"      if (|{valid} !== 1'b0 && ^{name} === 1'bx) report({index}, \"{name}\");")
        else:
            lines.append(f"      if ({valid} !== 1'b0 && ^{name} === 1'bx) report({index}, \"{name}\");")
    lines += ["    end", "  endtask", ""]

    lines += ["  initial begin", "    clk = 1'b0;", "    seen = 0;", "    failures = 0;", "    cycle = 0;"]
    lines += [f"    {name} = {width}'d0;" for name, width in inputs if name != "clk"]
    lines += [f"    repeat ({reset_cycles}) @(posedge clk);", "    @(negedge clk);", "    check;",
              "    rst_n = 1'b1;"]
    lines += [f"    for (cycle = 1; cycle <= {init_cycles + idle_cycles}; cycle = cycle + 1) begin",
              "      @(negedge clk);", "      check;"]
    if "init_done" in names:
        lines += [f"      if (cycle == {init_cycles}) init_done = 1'b1;"]
    lines += ["    end"]
    lines += ["    unknown = 0;",
              f"    for (cycle = 0; cycle < {len(control) + len(payload)}; cycle = cycle + 1)",
              "      unknown = unknown + seen[cycle];",
              "    if (failures == 0) $display(\"PASS reset from X\");",
              "    else $display(\"FAIL reset from X: %0d outputs unknown\", unknown);",
              "    $finish;", "  end", "", "endmodule", ""]
    return "\n".join(lines), control, payload


# Output is streamed to the log rather than captured, to keep what a timed-out run printed.
def run_logged(command, log, mode):
    with open(log, mode) as f:
        f.write(" ".join(command) + "\n")
        f.flush()
        start = f.tell()
        try:
            code = subprocess.run(command, stdout=f, stderr=subprocess.STDOUT,
                                  timeout=ICARUS_TIMEOUT).returncode
        except subprocess.TimeoutExpired:
            return None, "", f"{command[0]} wall-clock time-out"
        except OSError as error:
            return None, "", f"{command[0]} did not start: {error}"
    with open(log, "rb") as f:
        f.seek(start)
        return code, f.read().decode(errors="replace"), None


def reset_one(folder, args):
    unit, netlist, commit = run_folder(folder)
    if not os.path.isfile(netlist):
        return unit, commit, False, f"no netlist at {netlist}"
    work = os.path.join(args.out, os.path.basename(os.path.dirname(os.path.normpath(folder))), unit)
    os.makedirs(work, exist_ok=True)
    names, top = read_modules(netlist)
    if top != unit:
        return unit, commit, False, f"the netlist's top module is {top}"
    port_list = read_ports(netlist, top)
    try:
        bench, control, payload = reset_bench(top, port_list, args.reset_cycles, args.init_cycles,
                                              args.idle_cycles)
    except RuntimeError as error:
        return unit, commit, False, str(error)
    with open(os.path.join(work, "gls_reset_tb.v"), "w") as f:
        f.write(bench)
    with open(os.path.join(work, "outputs.txt"), "w") as f:
        f.write("".join(f"control {name} {width}\n" for name, width in control))
        f.write("".join(f"payload {name} {width} {valid}\n" for name, width, valid, _ in payload))

    log = os.path.join(work, "icarus.log")
    sim = os.path.join(work, "sim.vvp")
    start = time.time()
    code, out, error = run_logged(["iverilog", "-g2005", "-o", sim, "-s", "gls_reset_tb",
                                 os.path.join(work, "gls_reset_tb.v"), netlist] + args.cells + args.models,
                                log, "w")
    if error:
        return unit, commit, False, error
    if code != 0:
        return unit, commit, False, f"iverilog exit code {code}, log {log}"
    # Icarus before version 13 leaves the delayed signals of the flops' timing checks undriven.
    if "will not be driven" in out:
        return unit, commit, False, f"iverilog leaves cell signals undriven (version 13 needed), log {log}"
    compiled = time.time()
    code, out, error = run_logged(["vvp", "-n", sim], log, "a")
    if error:
        return unit, commit, False, error
    os.remove(sim)
    verdict = [line for line in out.splitlines() if line.startswith(("PASS ", "FAIL "))]
    unknown = [line for line in out.splitlines() if line.startswith("X ")]
    timing = f"compile {compiled - start:.0f} s, run {time.time() - compiled:.0f} s"
    if code != 0 or len(verdict) != 1:
        return unit, commit, False, f"vvp exit code {code}, no single verdict, log {log}"
    if verdict[0].startswith("PASS "):
        return unit, commit, True, f"{len(control)} control and {len(payload)} payload outputs, {timing}"
    return unit, commit, False, f"{verdict[0]} ({'; '.join(unknown[:6])}), {timing}, log {log}"


def reset_command(args):
    failed = 0
    done = set()
    for folder in args.runs:
        build = os.path.basename(os.path.dirname(os.path.normpath(folder)))
        unit = os.path.basename(os.path.normpath(folder))
        if (build, unit) in done:
            unit, commit, ok, detail = unit, "unknown", False, "a second run of this build and unit"
        else:
            unit, commit, ok, detail = reset_one(folder, args)
        done.add((build, unit))
        print(f"{'PASS' if ok else 'FAIL'} reset {build}/{unit} RTL {commit[:12]}: {detail}", flush=True)
        failed += not ok
    print(f"{len(args.runs) - failed} passed, {failed} failed")
    return 1 if failed or not args.runs else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)

    top = commands.add_parser("top", help="file list of the top with units replaced by their netlists")
    top.add_argument("--out", required=True)
    top.add_argument("--rtl-flist", required=True)
    top.add_argument("--unit", dest="units", action="append", default=[],
                     help="a unit that emb_top or emb_ctl instantiates")
    top.add_argument("--cell", dest="cells", action="append", required=True)
    top.add_argument("--model", dest="models", action="append", default=[])
    top.add_argument("runs", nargs="*")

    reset = commands.add_parser("reset", help="release reset from X and check the control outputs")
    reset.add_argument("--out", required=True)
    reset.add_argument("--cell", dest="cells", action="append", required=True)
    reset.add_argument("--model", dest="models", action="append", default=[])
    reset.add_argument("--reset-cycles", type=int, default=16)
    reset.add_argument("--init-cycles", type=int, default=1024)
    reset.add_argument("--idle-cycles", type=int, default=300)
    reset.add_argument("runs", nargs="*")

    args = parser.parse_args()
    missing = [path for path in args.cells + args.models if not os.path.isfile(path)]
    if missing:
        print(f"FAIL {args.command}: missing model files {' '.join(missing)}")
        return 1
    if args.command == "top":
        return top_command(args)
    return reset_command(args)


if __name__ == "__main__":
    sys.exit(main())
