#!/usr/bin/env python3

import argparse
import re
import sys
from pathlib import Path

PIN_FORM = re.compile(r"(input|output) (model|netlist) (none|-?\d+(?:\.\d+)?) (\S+)")
TOLERANCE = 0.1


def read_pins(path):
    if not path.is_file():
        raise ValueError(f"{path}: missing")
    pins = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = PIN_FORM.fullmatch(line)
        if match is None:
            raise ValueError(f"{path}:{number}: unparsed line: {line!r}")
        direction, kind, slack, name = match.groups()
        pins[name.replace("\\", "")] = (kind, None if slack == "none" else float(slack))
    if not pins:
        raise ValueError(f"{path}: no pins")
    return pins


def unit_of(name):
    return name.rpartition("/")[0]


def main():
    parser = argparse.ArgumentParser(description="Compare the boundary pins of two assembled runs.")
    parser.add_argument("full", type=Path, help="build/sta_top/<build>")
    parser.add_argument("model", type=Path, help="build/sta_top_model/<build>")
    parser.add_argument("--margin", type=float, required=True)
    args = parser.parse_args()

    try:
        full = read_pins(args.full / "pins.txt")
        model = read_pins(args.model / "pins.txt")
    except ValueError as error:
        print(f"FAIL {error}", file=sys.stderr)
        return 1

    # Without a timing model every pin must match the full run. With one, a path through the model
    # may have more slack than in the full run, by the margin at most.
    modelled = any(kind == "model" for kind, _ in model.values())
    errors = []
    if set(full) != set(model):
        errors.append(f"{len(set(full) ^ set(model))} pins are in one run only, for example "
                      f"{sorted(set(full) ^ set(model))[0]}")

    # Difference of each pin, model slack less full slack, by unit
    units = {}
    for name in sorted(set(full) & set(model)):
        kind, slack = model[name]
        reference = full[name][1]
        row = units.setdefault(unit_of(name), {"kind": kind, "pins": 0, "timed": 0, "equal": 0,
                                               "low": None, "high": None, "worst": None})
        row["pins"] += 1
        if (slack is None) != (reference is None):
            errors.append(f"{name}: slack {slack} against {reference} in the full run")
            continue
        if slack is None:
            continue
        row["timed"] += 1
        difference = slack - reference
        row["equal"] += abs(difference) <= TOLERANCE
        if row["low"] is None or difference < row["low"][0]:
            row["low"] = (difference, name)
        if row["high"] is None or difference > row["high"][0]:
            row["high"] = (difference, name)
        if row["worst"] is None or reference < row["worst"][0]:
            row["worst"] = (reference, slack, name)
        if not modelled and abs(difference) > TOLERANCE:
            errors.append(f"{name}: interface logic gives {slack}, the full run {reference}")
        if difference > args.margin:
            errors.append(f"{name}: {difference:.1f} ps more slack than in the full run, margin "
                          f"{args.margin:g} ps")

    header = ("unit", "kind", "pins", "with a path", "equal", "lowest difference",
              "highest difference", "worst full", "worst model")
    rows = []
    for unit, row in units.items():
        low = f"{row['low'][0]:.1f}" if row["low"] else ""
        high = f"{row['high'][0]:.1f}" if row["high"] else ""
        worst = row["worst"]
        rows.append((unit, row["kind"], row["pins"], row["timed"], row["equal"], low, high,
                     f"{worst[0]:.1f}" if worst else "", f"{worst[1]:.1f}" if worst else ""))
    widths = [max(len(str(row[i])) for row in [header] + rows) for i in range(len(header))]
    for row in [header] + rows:
        print("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip())

    for unit, row in units.items():
        if row["low"] and (row["low"][0] < -TOLERANCE or row["high"][0] > TOLERANCE):
            print(f"{unit}: slack from {row['low'][0]:.1f} ps ({row['low'][1]}) to "
                  f"{row['high'][0]:.1f} ps ({row['high'][1]}) off the full run")

    for error in errors[:50]:
        print(f"FAIL {error}", file=sys.stderr)
    if len(errors) > 50:
        print(f"FAIL and {len(errors) - 50} more", file=sys.stderr)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
