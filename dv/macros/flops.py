#!/usr/bin/env python3
import argparse
import json
import re
import sys
from collections import defaultdict

FLOP_TYPES = {
    "$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce", "$aldff", "$aldffe",
    "$dffsr", "$dffsre",
}
ARRAY_LIMIT = 4096


def fold(name):
    return re.sub(r"\[\d+\]", "[*]", name.lstrip("\\"))


# Registers are grouped by the net that they drive and arrays ($mem_v2) by their name, both with
# generate indices folded. Synthesis builds both from flops. Black boxes are the macros. A group
# is marked when one of its cells holds more than 4,096 bits.
def structures(netlist, top):
    module = netlist["modules"][top]
    by_bit = {}
    for net, info in module.get("netnames", {}).items():
        if info.get("hide_name", 0):
            continue
        for bit in info["bits"]:
            if isinstance(bit, int):
                by_bit.setdefault(bit, net)

    found = defaultdict(lambda: [0, 0])
    macros = defaultdict(int)
    for cell_name, cell in module.get("cells", {}).items():
        kind = cell["type"]
        if kind in FLOP_TYPES:
            q_bits = cell["connections"].get("Q", [])
            named = [by_bit[b] for b in q_bits if isinstance(b, int) and b in by_bit]
            entry = found[("register", fold(named[0] if named else cell_name))]
            entry[0] += len(q_bits)
            entry[1] += 1
        elif kind == "$mem_v2":
            params = cell["parameters"]
            # A memory without a write port is a constant table, which becomes logic.
            if int(params["WR_PORTS"], 2) == 0:
                continue
            bits = int(params["WIDTH"], 2) * int(params["SIZE"], 2)
            entry = found[("array", fold(params.get("MEMID", cell_name)))]
            entry[0] += bits
            entry[1] += 1
        elif not kind.startswith("$"):
            macros[kind.lstrip("\\")] += 1
    return found, macros


def main():
    parser = argparse.ArgumentParser(description="flop bits per unit from Yosys JSON netlists")
    parser.add_argument("netlists", nargs="+", help="one flattened netlist per unit")
    parser.add_argument("--min-bits", type=int, default=1024)
    args = parser.parse_args()

    for path in args.netlists:
        with open(path) as handle:
            netlist = json.load(handle)
        tops = [name for name, module in netlist["modules"].items()
                if module.get("attributes", {}).get("top")]
        if len(tops) != 1:
            sys.exit(f"error: {path} has {len(tops)} top modules")
        top = tops[0]
        found, macros = structures(netlist, top)
        if not found:
            sys.exit(f"error: no flop in {top} ({path})")

        total = sum(bits for bits, _ in found.values())
        macro_text = ", ".join(f"{count} x {name}" for name, count in sorted(macros.items()))
        print(f"{top}: {total} flop bits, macros: {macro_text or 'none'}")
        for (kind, name), (bits, count) in sorted(found.items(), key=lambda item: -item[1][0]):
            if bits < args.min_bits:
                break
            note = "  (over 4096 bits each)" if bits // count > ARRAY_LIMIT else ""
            print(f"  {bits:8d}  {kind:8s}  {count:4d} x  {name}{note}")


if __name__ == "__main__":
    main()
