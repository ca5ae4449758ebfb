#!/usr/bin/env python3

import argparse
import re
import sys
from pathlib import Path

SDC = Path(__file__).resolve().parent / "emb.sdc"
NUMBER = r"-?\d+(?:\.\d+)?"
PATH = rf"({NUMBER}) (\S+) (\S+) (\S+) (\S+) (\S+)"
PATH_FORM = re.compile(PATH)
SUMMARY_FORMS = {
    "build": re.compile(r"large|small"),
    "period": re.compile(NUMBER),
    "cells": re.compile(r"\d+"),
    "units": re.compile(r"\d+"),
    "worst": PATH_FORM,
    "slack": re.compile(r"none"),
    "tns": re.compile(NUMBER),
    "failing": re.compile(r"\d+"),
}
BOUNDARY_FORM = re.compile(rf"(\S+) (input|output) (?:none|(\d+) ({NUMBER}) {PATH})")
SLEW_FORM = re.compile(rf"({NUMBER}) (\S+)")
PIN_FORM = re.compile(rf"(input|output) (model|netlist) (none|{NUMBER}) (\S+)")
THROUGH_FORM = re.compile(rf"(\S+) (?:(none)|nopins (\S+)|({NUMBER}) (model|netlist) {PATH})")
COMMIT_FORM = re.compile(r"(timed) ([0-9a-f]{40})|(run) (\S+) ([0-9a-f]{40}) (\d+)")
UNCONSTRAINED_FORM = re.compile(r"Warning: There (?:are|is) \d+ unconstrained endpoints?\.")
SHOWN_FAILING = 50


def read_lines(path):
    if not path.is_file():
        raise ValueError(f"{path}: missing")
    return path.read_text().splitlines()


def parse(path, form):
    rows = []
    for number, line in enumerate(read_lines(path), 1):
        match = form.fullmatch(line)
        if match is None:
            raise ValueError(f"{path}:{number}: unparsed line: {line!r}")
        rows.append(match.groups())
    return rows


def read_summary(path):
    fields = {}
    for number, line in enumerate(read_lines(path), 1):
        key, _, value = line.partition(" ")
        form = SUMMARY_FORMS.get(key)
        match = form.fullmatch(value) if form else None
        if match is None or key in fields:
            raise ValueError(f"{path}:{number}: unparsed or repeated line: {line!r}")
        fields[key] = match.groups() if key == "worst" else value
    required = {"build", "period", "cells", "units", "tns", "failing"}
    missing = required - set(fields)
    if not {"worst", "slack"} & set(fields):
        missing.add("worst")
    if missing:
        raise ValueError(f"{path}: missing {missing}")
    return fields


def read_memory(path):
    text = "\n".join(read_lines(path))
    memory = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
    elapsed = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)", text)
    if memory is None or elapsed is None:
        raise ValueError(f"{path}: no memory or elapsed time")
    return int(memory.group(1)) / 2**20, elapsed.group(1)


def unconstrained_beside(warnings, constants):
    """The check_setup lines less the unconstrained endpoints that are constant model outputs."""
    kept, names = [], None
    for line in warnings:
        match = UNCONSTRAINED_FORM.fullmatch(line)
        if match:
            names = []
            continue
        if names is not None and " " not in line:
            if line not in constants:
                names.append(line)
            continue
        if names:
            kept += [f"Warning: There are {len(names)} unconstrained endpoints."] + names
        names = None
        kept.append(line)
    if names:
        kept += [f"Warning: There are {len(names)} unconstrained endpoints."] + names
    return kept


def table(header, rows):
    widths = [max(len(str(row[i])) for row in [header] + rows) for i in range(len(header))]
    for row in [header] + rows:
        print("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip())
    print()


def path_row(groups):
    slack, launch, through, capture, start, end = groups
    return [slack, launch, through, capture, f"{start} -> {end}"]


def main():
    parser = argparse.ArgumentParser(description="Check the timing of the assembled emb_top.")
    parser.add_argument("sta_dir", type=Path, help="build/sta_top/<build>")
    parser.add_argument("--paths", type=Path, required=True,
                        help="the list of named paths that sta_top.tcl timed (EMB_STA_PATHS)")
    parser.add_argument("--margin", type=float, default=0.0,
                        help="slack that every path through a timing model must keep (ps)")
    parser.add_argument("--model-slew", type=float, default=0.0,
                        help="input slew that the timing models were written for (ps)")
    args = parser.parse_args()
    sta_dir = args.sta_dir

    errors = []
    try:
        period = float(re.search(rf"^set clk_period ({NUMBER})$", SDC.read_text(), re.M).group(1))
        commits = parse(sta_dir / "rtl_commits.txt", COMMIT_FORM)
        summary = read_summary(sta_dir / "summary.txt")
        boundaries = parse(sta_dir / "boundaries.txt", BOUNDARY_FORM)
        routes = parse(sta_dir / "routes.txt", PATH_FORM)
        failing = parse(sta_dir / "failing.txt", PATH_FORM)
        check = read_lines(sta_dir / "check_setup.rpt")
        pins = parse(sta_dir / "pins.txt", PIN_FORM)
        named = parse(sta_dir / "through.txt", THROUGH_FORM)
        names = [line.split()[0] for line in read_lines(args.paths)
                 if line.strip() and not line.strip().startswith("#")]
        slews = parse(sta_dir / "model_slews.txt", SLEW_FORM)
        constants = set(read_lines(sta_dir / "model_constants.txt"))
        memory, elapsed = read_memory(sta_dir / "sta_time.txt")
        for name in ("worst_path.rpt", "endpoints.rpt", "failing_paths.rpt", "boundaries.rpt",
                     "through.rpt"):
            read_lines(sta_dir / name)
    except (ValueError, OSError, AttributeError) as error:
        print(f"FAIL {error}", file=sys.stderr)
        return 1

    # RTL
    timed = [row[1] for row in commits if row[0] == "timed"]
    print(f"RTL commit {timed[0] if timed else 'none'}")
    runs = [(row[3], row[4][:7], row[5]) for row in commits if row[2] == "run"]
    table(("run", "rtl", "files checked"), runs)
    if len(timed) != 1 or not runs:
        errors.append(f"{sta_dir}/rtl_commits.txt: no timed commit or no run")

    # Whole design
    print(f"build {summary['build']}, {summary['cells']} cells, {summary['units']} unit instances, "
          f"OpenSTA {memory:.1f} GB peak in {elapsed}")
    if float(summary["period"]) != period:
        errors.append(f"timed at {summary['period']} ps, {SDC.name} has {period:g} ps")
    if "worst" not in summary:
        errors.append("no constrained path")
    else:
        print(f"worst slack {summary['worst'][0]} ps, TNS {summary['tns']} ps, "
              f"{summary['failing']} failing endpoints\n")
        if float(summary["worst"][0]) < 0:
            errors.append(f"negative slack {summary['worst'][0]} ps, {len(failing)} failing endpoints")
    if int(summary["failing"]) != len(failing):
        errors.append(f"summary counts {summary['failing']} failing endpoints, failing.txt has "
                      f"{len(failing)}")
    warnings = [line.strip() for line in check if line.strip()]
    if constants:
        warnings = unconstrained_beside(warnings, constants)
    if warnings:
        shown = "; ".join(warnings[:10]) + ("; ..." if len(warnings) > 10 else "")
        errors.append(f"{sta_dir}/check_setup.rpt, {len(warnings)} lines: {shown}")

    # Unit boundaries
    if len(boundaries) != 2 * int(summary["units"]):
        errors.append(f"{len(boundaries)} boundary searches for {summary['units']} units")
    rows = []
    for unit, direction, count, last, *path in boundaries:
        if count is None:
            rows.append([unit, direction, "", "", "none", "", "", ""])
        else:
            rows.append([unit, direction, count, last] + path_row(path))
    table(("unit", "side", "endpoints", "last slack", "slack", "launch", "through", "capture",
           "path"), rows)

    print("worst path of each route among the endpoints searched")
    table(("slack", "launch", "through", "capture", "path"), [path_row(row) for row in routes])

    # Named paths
    print(f"worst path through the pins of each line of {args.paths.name}")
    rows = []
    for name, none, missing, arrival, kind, *path in named:
        if missing:
            errors.append(f"{args.paths.name}: no pin matches {missing} ({name})")
            rows.append([name, "", "", f"no pin {missing}", "", "", "", ""])
        elif none:
            rows.append([name, "", "", "no path", "", "", "", ""])
        else:
            rows.append([name, arrival, kind] + path_row(path))
    table(("name", "arrival", "timed on", "slack", "launch", "through", "capture", "path"), rows)
    if [row[0] for row in named] != names:
        errors.append(f"through.txt has {[row[0] for row in named]}, {args.paths.name} names {names}")

    if failing:
        print(f"failing endpoints ({len(failing)}, the worst {SHOWN_FAILING} shown)")
        table(("slack", "launch", "through", "capture", "path"),
              [path_row(row) for row in failing[:SHOWN_FAILING]])

    # Timing models
    if slews:
        worst_slew = max(slews, key=lambda row: float(row[0]))
        print(f"{len(slews)} model inputs, largest slew {worst_slew[0]} ps at {worst_slew[1]}, "
              f"models written for {args.model_slew:g} ps")
        if float(worst_slew[0]) > args.model_slew:
            errors.append(f"a model input sees a slew of {worst_slew[0]} ps, above the "
                          f"{args.model_slew:g} ps its model was written for")
    modelled = [row for row in pins if row[1] == "model"]
    timed = [row for row in modelled if row[2] != "none"]
    if modelled:
        worst = min(timed, key=lambda row: float(row[2]), default=None)
        print(f"{len(modelled)} pins of timing models, {len(timed)} with a path, margin "
              f"{args.margin:g} ps, worst {worst[2] + ' ps at ' + worst[3] if worst else 'none'}")
        short = [row for row in timed if float(row[2]) < args.margin]
        if short:
            errors.append(f"{len(short)} model pins below the margin of {args.margin:g} ps, worst "
                          f"{min(float(row[2]) for row in short)} ps")
    print(f"{len(pins)} unit boundary pins, {sum(row[2] != 'none' for row in pins)} with a path")

    for error in errors:
        print(f"FAIL {error}", file=sys.stderr)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
