#!/usr/bin/env python3
"""Usage: miter.py GOLD_JSON GATE_JSON TOP RELAX GUARD OUT_DIR [OUTPUTS [MAP [ASSUME [INVARIANT
[SPLIT [GHOST]]]]]]

Every register that RELAX does not match is held once and read by both sides,
and the miter asserts that both sides compute the same next and reset value for
it, so the sharing holds in every reachable state. The mutated registers are
held per side and asserted equal wherever GUARD is false, and there the gate
side reads the original's copy, which that assertion justifies. GUARD names a
register as {name}, with \\1 and so on taken from RELAX. GUARD may instead give
one guard per group of registers as "PATTERN => GUARD" items separated by
semicolons, and then \\1 and so on come from the item's own PATTERN.

MAP, where given, relates a mutated register to the original's: the gate copy
must equal MAP with @ standing for the original's copy, instead of equalling
it. A mutated register without a reset starts from MAP of the original's
power-up value, so MAP must be one to one, such as an inversion of some bits.

SPLIT, given as "PATTERN at BIT", cuts every register that holds a whole net
matching PATTERN into the bits below BIT and those from BIT up, so that RELAX
can name one part as NET[0+:BIT] or NET[BIT+:WIDTH].

ASSUME is a rule of the unit's inputs, assumed in every cycle after reset, and
INVARIANT a property of the original, asserted in every cycle after reset,
which strengthens the induction. Both name inputs as they are and registers
and outputs of the original as {name}.

GHOST, given as "NAME[WIDTH] = NEXT", adds a register of the miter alone that is
cleared in reset and then loads NEXT, so that a guard, rule or output condition
can name a fact about the past as {NAME}, such as the rows allocated since
reset. NEXT names inputs as they are and registers of the original and the
ghost itself in braces.

Outputs are compared in every cycle, except those that OUTPUTS lists as
"port when EXPR", separated by commas, which are compared only where EXPR is
true. EXPR names an output of the original or the ghost as {name}, an output of
the mutant as {mutant:name}, and inputs as they are. An item may name a bit
range as "port[msb:lsb] when EXPR", and the bits of the port that no item
names are compared in every cycle.
"""
import json
import re
import sys

STATE_TYPES = {"$mem", "$mem_v2", "$memrd", "$memwr", "$memrd_v2", "$memwr_v2", "$meminit",
               "$meminit_v2", "$dlatch", "$adlatch", "$dlatchsr", "$sr", "$ff", "$anyinit",
               "$dffe", "$adffe", "$aldffe", "$sdff", "$sdffe", "$sdffce", "$dffsr", "$dffsre"}
FF_TYPES = {"$dff", "$adff", "$aldff"}


def fail(message):
    sys.exit(f"miter: {message}")


def ident(name):
    return re.sub(r"[^A-Za-z0-9_]", "_", name)


def param(cell, key):
    value = cell["parameters"][key]
    return int(value, 2) if isinstance(value, str) else int(value)


def bit_key(bits):
    return tuple((isinstance(bit, int), bit) for bit in bits)


def load(path, top):
    with open(path) as f:
        design = json.load(f)
    if top not in design["modules"] or len(design["modules"]) != 1:
        fail(f"{path} does not hold {top} alone, flattened")
    return design, design["modules"][top]


def split_registers(module, public, split):
    """Cuts each flip-flop that holds a whole net matching the pattern in two at the bit."""
    pattern, at = split.rsplit(" at ", 1)
    at = int(at)
    count = 0
    for cell_name, cell in list(module["cells"].items()):
        if cell["type"] not in FF_TYPES:
            continue
        q = cell["connections"]["Q"]
        first = public.get(q[0])
        if first is None or first[1] != 0 or not re.fullmatch(pattern, first[0]):
            continue
        if module["netnames"][first[0]]["bits"] != q or not 0 < at < len(q):
            continue
        for part, (low, high) in (("lo", (0, at)), ("hi", (at, len(q)))):
            piece = json.loads(json.dumps(cell))
            piece["parameters"]["WIDTH"] = format(high - low, "032b")
            for key in ("ARST_VALUE",):
                if key in piece["parameters"]:
                    value = format(param(cell, key), f"0{len(q)}b")
                    piece["parameters"][key] = value[len(q) - high:len(q) - low]
            for port in ("Q", "D", "AD"):
                if port in piece["connections"]:
                    piece["connections"][port] = cell["connections"][port][low:high]
            module["cells"][f"{cell_name}_{part}"] = piece
        del module["cells"][cell_name]
        count += 1
    if count == 0:
        fail(f"no register matches the split {split}")
    # The upper piece gets a net of its own, so that it is named as a slice.
    for name, net in list(module["netnames"].items()):
        if net.get("hide_name", 0) == 0 and re.fullmatch(pattern, name):
            for offset, bit in enumerate(net["bits"]):
                if isinstance(bit, int) and offset >= at:
                    public[bit] = (name, offset)


def evert(path, top, new_name, split="-"):
    """Turns every flip-flop into ports and returns the register list."""
    design, module = load(path, top)
    public = {}
    for name, net in module["netnames"].items():
        if net.get("hide_name", 0) == 0:
            for offset, bit in enumerate(net["bits"]):
                if isinstance(bit, int):
                    public.setdefault(bit, (name, offset))
    if split != "-":
        split_registers(module, public, split)
    ports = module["ports"]
    regs = {}
    by_bits = {}
    for name, net in module["netnames"].items():
        if net.get("hide_name", 0) == 0:
            by_bits.setdefault(bit_key(net["bits"]), set()).add(name)

    def add_port(port, bits, direction):
        if port in ports:
            fail(f"{path}: port name {port} is not unique")
        ports[port] = {"direction": direction, "bits": bits}

    for cell_name, cell in list(module["cells"].items()):
        kind = cell["type"]
        if kind in STATE_TYPES or not kind.startswith("$"):
            fail(f"{path}: {cell_name} of type {kind} cannot be compared")
        if kind not in FF_TYPES:
            continue
        if param(cell, "CLK_POLARITY") != 1:
            fail(f"{path}: {cell_name} is clocked on the falling edge")
        conns = cell["connections"]
        q = conns["Q"]
        name = None
        first = public.get(q[0])
        if first is not None:
            net, low = first
            bits = module["netnames"][net]["bits"]
            if bits[low:low + len(q)] == q:
                name = net if (low == 0 and len(q) == len(bits)) else f"{net}[{low}+:{len(q)}]"
        if name is None:
            name = re.sub(r"\$\d+", "", cell_name)
        if name in regs:
            fail(f"{path}: two registers share the name {name}")
        key = ident(name)
        aliases = set(by_bits.get(bit_key(q), ()))
        reg = {"width": len(q), "key": key, "aliases": aliases | {name}}
        add_port("q_" + key, q, "input")
        add_port("d_" + key, conns["D"], "output")
        if kind == "$adff":
            reg["load"] = "ar_" + key
            reg["load_high"] = param(cell, "ARST_POLARITY") == 1
            reg["value"] = param(cell, "ARST_VALUE")
            add_port("ar_" + key, conns["ARST"], "output")
        elif kind == "$aldff":
            reg["load"] = "al_" + key
            reg["load_high"] = param(cell, "ALOAD_POLARITY") == 1
            reg["value"] = None
            add_port("al_" + key, conns["ALOAD"], "output")
            add_port("ad_" + key, conns["AD"], "output")
        del module["cells"][cell_name]
        regs[name] = reg

    for name, net in module["netnames"].items():
        if name.endswith("proof_rdata"):
            add_port("rd_" + ident(name), net["bits"], "input")
        elif name.endswith("proof_request"):
            add_port("rq_" + ident(name), net["bits"], "output")
    design["modules"] = {new_name: module}
    return design, regs


def main():
    gold_path, gate_path, top, relax, guard, out_dir = sys.argv[1:7]
    masks = sys.argv[7] if len(sys.argv) > 7 else "-"
    mapping = sys.argv[8] if len(sys.argv) > 8 else "-"
    assumption = sys.argv[9] if len(sys.argv) > 9 else "-"
    invariant = sys.argv[10] if len(sys.argv) > 10 else "-"
    split = sys.argv[11] if len(sys.argv) > 11 else "-"
    ghost_text = sys.argv[12] if len(sys.argv) > 12 else "-"

    ghosts = {}
    if ghost_text != "-":
        found = re.fullmatch(r"\s*(\w+)\[(\d+)\]\s*=\s*(.+)", ghost_text)
        if not found:
            fail(f"cannot read the ghost '{ghost_text}'")
        ghosts[found.group(1)] = (int(found.group(2)), found.group(3))

    def mapped(value):
        return value if mapping == "-" else "(" + mapping.replace("@", value) + ")"
    gold, gold_regs = evert(gold_path, top, "gold", split)
    gate, gate_regs = evert(gate_path, top, "gate", split)
    if set(gold_regs) != set(gate_regs):
        diff = sorted(set(gold_regs) ^ set(gate_regs))[:5]
        fail(f"the two sides have different registers, for example {diff}")
    gold_ports = gold["modules"]["gold"]["ports"]
    gate_ports = gate["modules"]["gate"]["ports"]
    shape = lambda ports: {k: (v["direction"], len(v["bits"])) for k, v in ports.items()}
    if shape(gold_ports) != shape(gate_ports):
        fail("the two sides have different ports")
    # A module without registers, such as a format conversion, is compared as it is, and the
    # miter's own clock only counts its steps.
    clocked = bool(gold_regs)
    if clocked and gold_ports.get("clk", {}).get("direction") != "input":
        fail("the unit has no clock input clk")
    has_reset = gold_ports.get("rst_n", {}).get("direction") == "input"

    relaxed = {}
    if relax != "-":
        relaxed = {n: m for n in gold_regs for m in [re.fullmatch(relax, n)] if m}
        if not relaxed:
            fail(f"no register matches {relax}")
    # A guard may name a register by any net that carries exactly its value.
    by_alias = {}
    for reg in gold_regs.values():
        for alias in reg["aliases"]:
            by_alias[alias] = reg["key"]

    def guard_register(found):
        if found.group(1) in ghosts:
            return "ghost_" + found.group(1)
        if found.group(1) not in by_alias:
            fail(f"the guard names {found.group(1)}, which is no register")
        return "gold_q_" + by_alias[found.group(1)]

    def original(found):
        name = found.group(1)
        if name in ghosts:
            return "ghost_" + name
        if name in by_alias:
            return "gold_q_" + by_alias[name]
        if gold_ports.get(name, {}).get("direction") == "output":
            return "gold_" + name
        fail(f"{name} is no register or output of the original")

    rules = []
    for kind, expr in (("assume", assumption), ("assert", invariant)):
        if expr != "-":
            text = re.sub(r"\{([^}]+)\}", original, expr)
            rules.append(f"    if (step >= 3'd2) {kind} ({text});")

    # A guard of several items gives each relaxed register the first item whose pattern it
    # matches, and then \1 and so on come from that pattern.
    items = []
    if guard != "-" and "=>" in guard:
        for item in guard.split(";"):
            parts = item.split("=>", 1)
            if len(parts) != 2:
                fail(f"cannot read the guard item '{item.strip()}'")
            items.append((parts[0].strip(), parts[1].strip()))
    guards = {}
    for name, match in relaxed.items():
        if guard == "-":
            continue
        expr = match.expand(guard) if not items else None
        for pattern, text in items:
            found = re.fullmatch(pattern, name)
            if found:
                expr = found.expand(text)
                break
        if expr is None:
            fail(f"no guard item names the relaxed register {name}")
        guards[name] = re.sub(r"\{([^}]+)\}", guard_register, expr)
    for name, reg in gold_regs.items():
        other = gate_regs[name]
        if name not in relaxed and (reg.get("value") != other.get("value")
                                    or reg.get("load") != other.get("load")):
            fail(f"register {name} differs in its reset between the two sides")

    # OUTPUTS COMPARED UNDER A CONDITION
    conditions = {}
    if masks != "-":
        for item in masks.split(","):
            parts = item.strip().split(" when ", 1)
            target = re.fullmatch(r"(\w+)(?:\[(\d+):(\d+)\])?", parts[0])
            if len(parts) != 2 or not target or target.group(1) not in gold_ports \
                    or gold_ports[target.group(1)]["direction"] != "output":
                fail(f"cannot read the output condition '{item}'")
            port = target.group(1)
            width = len(gold_ports[port]["bits"])
            msb, lsb = (width - 1, 0) if target.group(2) is None else \
                (int(target.group(2)), int(target.group(3)))
            if not 0 <= lsb <= msb < width:
                fail(f"bits {msb}:{lsb} in '{item}' are outside {port}")
            for side, name in re.findall(r"\{(mutant:)?([^}]+)\}", parts[1]):
                if gold_ports.get(name, {}).get("direction") != "output" and \
                        (side or name not in ghosts):
                    fail(f"{name} in '{item}' is not an output")
            expr = re.sub(r"\{mutant:(\w+)\}", r"gate_\1", parts[1])
            expr = re.sub(r"\{([^}]+)\}", lambda m: ("ghost_" if m.group(1) in ghosts else "gold_")
                          + m.group(1), expr)
            conditions.setdefault(port, []).append((msb, lsb, expr))

    with open(f"{out_dir}/gold.json", "w") as f:
        json.dump(gold, f)
    with open(f"{out_dir}/gate.json", "w") as f:
        json.dump(gate, f)

    # MITER
    state_in = {"q_" + r["key"] for r in gold_regs.values()}
    inputs = [(p, len(v["bits"])) for p, v in gold_ports.items()
              if v["direction"] == "input" and p not in state_in]
    outputs = [(p, len(v["bits"])) for p, v in gold_ports.items() if v["direction"] == "output"]
    state_out = set()
    for r in gold_regs.values():
        state_out |= {"d_" + r["key"], "ar_" + r["key"], "al_" + r["key"], "ad_" + r["key"]}
    lines = ["module proof_top ("]
    lines += [f"    input wire [{w - 1}:0] {p}," for p, w in inputs if p != "clk"]
    lines += ["    input wire clk", ");", ""]
    for p, w in outputs:
        lines.append(f"  wire [{w - 1}:0] gold_{p};")
        lines.append(f"  wire [{w - 1}:0] gate_{p};")
    for side in ("gold", "gate"):
        conns = [f"      .{p}({p})" for p, _ in inputs]
        for name, r in gold_regs.items():
            source = f"gold_q_{r['key']}"
            if name in relaxed and side == "gate":
                source = f"gate_q_{r['key']}"
                if name in guards:
                    source = (f"(({guards[name]}) ? gate_q_{r['key']} : "
                              f"{mapped('gold_q_' + r['key'])})")
            conns.append(f"      .q_{r['key']}({source})")
        conns += [f"      .{p}({side}_{p})" for p, _ in outputs]
        lines += [f"\n  {side} u_{side} (", ",\n".join(conns), "  );"]

    lines.append("")
    checks = []
    for name in gold_regs:
        key, width = gold_regs[name]["key"], gold_regs[name]["width"]
        apart = name in relaxed
        for side in ("gold", "gate"):
            r = gate_regs[name] if side == "gate" else gold_regs[name]
            held = f"{side}_s_{key}" if apart else f"gold_s_{key}"
            if side == "gold" or apart:
                lines.append(f"  reg [{width - 1}:0] {held};")
            if r.get("load") is None:
                visible = held
                after = f"{side}_d_{key}"
            else:
                active = f"{side}_{r['load']}" if r["load_high"] else f"!{side}_{r['load']}"
                value = f"{width}'d{r['value']}" if r["value"] is not None else f"{side}_ad_{key}"
                visible = f"({active} ? {value} : {held})"
                after = f"({active} ? {value} : {side}_d_{key})"
            if side == "gold" or apart:
                lines.append(f"  wire [{width - 1}:0] {side}_q_{key} = {visible};")
                lines.append(f"  always @(posedge clk) {held} <= {after};")
            else:
                lines.append(f"  wire [{width - 1}:0] gate_view_{key} = {visible};")
                checks.append(f"    assert (gate_view_{key} == gold_q_{key});")
                lines.append(f"  wire [{width - 1}:0] gate_next_{key} = {after};")
                lines.append(f"  wire [{width - 1}:0] gold_next_{key} = "
                             f"{after.replace('gate_', 'gold_')};")
                checks.append(f"    assert (gate_next_{key} == gold_next_{key});")
        if apart and name in guards:
            checks.append(f"    assert (({guards[name]}) || {mapped('gold_q_' + key)} == gate_q_{key});")
        if apart and mapping != "-" and gold_regs[name].get("load") is None:
            checks.append(f"    if (step == 3'd0) assume (gate_s_{key} == {mapped('gold_s_' + key)});")
    # GHOST REGISTERS
    for name, (width, after) in ghosts.items():
        text = re.sub(r"\{([^}]+)\}", original, after)
        reset = "!rst_n" if has_reset else "1'b0"
        lines.append(f"  reg [{width - 1}:0] ghost_s_{name};")
        lines.append(f"  wire [{width - 1}:0] ghost_{name} = {reset} ? {width}'d0 : ghost_s_{name};")
        lines.append(f"  always @(posedge clk) ghost_s_{name} <= {reset} ? {width}'d0 : ({text});")
    lines.append("")
    for p, w in outputs:
        if p in conditions:
            named = set()
            for msb, lsb, expr in conditions[p]:
                bits = f"[{msb}:{lsb}]"
                checks.append(f"    assert (!({expr}) || gate_{p}{bits} == gold_{p}{bits});")
                named |= set(range(lsb, msb + 1))
            for b in range(w):
                if b not in named:
                    checks.append(f"    assert (gate_{p}[{b}] == gold_{p}[{b}]);")
        elif p not in state_out:
            checks.append(f"    assert (gate_{p} == gold_{p});")

    lines += ["", "  reg [2:0] step = 3'd0;", "",
              "  always @(posedge clk) begin",
              "    if (step != 3'd7) step <= step + 3'd1;",
              "  end", "",
              "  always @* begin"]
    if has_reset:
        lines.append("    if (step < 3'd2) assume (!rst_n);")
    lines += checks
    lines += rules
    lines += ["    cover (step == 3'd6);", "  end", "", "endmodule", ""]
    with open(f"{out_dir}/proof_top.sv", "w") as f:
        f.write("\n".join(lines))
    print(f"miter: {len(gold_regs)} registers, {len(relaxed)} relaxed, {len(inputs)} inputs, "
          f"{len(checks)} assertions")


if __name__ == "__main__":
    main()
