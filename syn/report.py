#!/usr/bin/env python3

import argparse
import re
import sys
from pathlib import Path

SDC = Path(__file__).resolve().parent / "emb.sdc"
STA_REPORTS = ("summary.txt", "groups.txt", "check_setup.rpt", "worst_path.rpt", "endpoints.rpt")
REQUIRED = ("unit", "build", "period", "cells", "slack", "tns")
NUMBER = r"-?\d+(\.\d+)?"

SUMMARY_FORMS = {
    "unit": re.compile(r"emb_\w+"),
    "build": re.compile(r"large|small"),
    "period": re.compile(NUMBER),
    "cells": re.compile(r"\d+"),
    "macro": re.compile(r"(fake\w+) (\d+)"),
    "slack": re.compile(rf"none|{NUMBER}"),
    "start": re.compile(r"\S+"),
    "end": re.compile(r"\S+"),
    "tns": re.compile(NUMBER),
}
GROUP_FORM = re.compile(rf"(\S+) (\d+) (?:none|({NUMBER}) (\S+) (\S+))")
CONFIG_FORM = re.compile(r"EMB_(BUILD|UNIT) += (\S+)")


def read_text(path):
    if not path.is_file():
        raise ValueError(f"{path}: missing")
    try:
        return path.read_text()
    except UnicodeDecodeError as error:
        raise ValueError(f"{path}: not text ({error.reason})")


def read_period():
    match = re.search(rf"^set clk_period ({NUMBER})$", read_text(SDC), re.M)
    if match is None:
        raise ValueError(f"{SDC}: no clock period")
    return float(match.group(1))


def read_summary(path):
    fields = {"macro": []}
    for number, line in enumerate(read_text(path).splitlines(), 1):
        key, _, value = line.partition(" ")
        form = SUMMARY_FORMS.get(key)
        match = form.fullmatch(value) if form else None
        if match is None:
            raise ValueError(f"{path}:{number}: unparsed line: {line!r}")
        if key == "macro":
            fields["macro"].append((match.group(1), int(match.group(2))))
        elif key in fields:
            raise ValueError(f"{path}:{number}: repeated {key}")
        else:
            fields[key] = value
    required = REQUIRED if fields.get("slack") == "none" else REQUIRED + ("start", "end")
    missing = [key for key in required if key not in fields]
    if missing:
        raise ValueError(f"{path}: missing {', '.join(missing)}")
    return fields


def read_groups(path):
    groups = []
    for number, line in enumerate(read_text(path).splitlines(), 1):
        match = GROUP_FORM.fullmatch(line)
        if match is None:
            raise ValueError(f"{path}:{number}: unparsed line: {line!r}")
        prefix, cells, slack, _, start, end = match.groups()
        path_text = f"{start} -> {end}" if slack else "no constrained path"
        groups.append(("", f"  {prefix}", "", "", cells, "", slack or "", path_text))
    return groups


def read_mocked(path):
    arrays = []
    lines = read_text(path).splitlines()
    for number in range(0, len(lines), 3):
        block = lines[number:number + 3]
        module = re.fullmatch(r"(\S+):", block[0])
        width = re.fullmatch(r"  width: (\d+)", block[1]) if len(block) > 1 else None
        size = re.fullmatch(r"  size: (\d+)", block[2]) if len(block) > 2 else None
        if not (module and width and size):
            raise ValueError(f"{path}:{number + 1}: unparsed lines: {block!r}")
        arrays.append(f"{size.group(1)} words x {width.group(1)} bits")
    return arrays


def short(commit):
    name, dirty, _ = commit.partition("-dirty")
    return name[:7] + dirty


def read_setup(run_dir):
    if not run_dir.is_dir():
        raise ValueError(f"{run_dir}: no such run")
    commit_file = run_dir / "rtl_commit.txt"
    commit = read_text(commit_file).strip()
    if not re.fullmatch(r"[0-9a-f]{7,40}(-dirty)?", commit):
        raise ValueError(f"{commit_file}:1: unparsed line: {commit!r}")

    config_file = run_dir / "config.mk"
    config = read_text(config_file)
    names = dict(match.groups() for match in CONFIG_FORM.finditer(config))
    if set(names) != {"BUILD", "UNIT"}:
        raise ValueError(f"{config_file}: no EMB_BUILD or EMB_UNIT")
    hierarchical = re.search(r"^export SYNTH_HIERARCHICAL = 1$", config, re.M)
    return commit, names["BUILD"], names["UNIT"], "hierarchical" if hierarchical else "flat"


def check_run(run_dir, period, errors):
    commit, build, unit, style = read_setup(run_dir)
    sta_dir = run_dir / "sta"
    missing = [name for name in STA_REPORTS if not (sta_dir / name).is_file()]
    if missing:
        errors.append(f"{run_dir}: no {', '.join(missing)} (synthesis or STA did not finish)")
        return commit, []

    fields = read_summary(sta_dir / "summary.txt")
    if (fields["build"], fields["unit"]) != (build, unit):
        errors.append(f"{run_dir}: summary is of {fields['build']}/{fields['unit']}, "
                      f"run is {build}/{unit}")
    if float(fields["period"]) != period:
        errors.append(f"{run_dir}: timed at {fields['period']} ps, {SDC.name} has {period:g} ps")
    if fields["slack"] == "none":
        errors.append(f"{run_dir}: no constrained path")
    elif float(fields["slack"]) < 0:
        errors.append(f"{run_dir}: negative slack {fields['slack']} ps, "
                      f"{fields['start']} -> {fields['end']}")

    check = sta_dir / "check_setup.rpt"
    errors += [f"{check}: {line}" for line in read_text(check).splitlines() if line.strip()]

    # Shrunk arrays
    flow_reports = run_dir / "reports" / "asap7" / unit / "base"
    arrays = read_mocked(flow_reports / "synth_mocked_memories.txt")
    log = run_dir / "logs" / "asap7" / unit / "base" / "1_2_yosys.log"
    names = re.findall(r"^Shrunk memory (\S+) from \d+ rows to 1$", read_text(log), re.M)
    if len(names) != len(arrays):
        errors.append(f"{log}: {len(names)} shrunk arrays named against {len(arrays)} listed")
    errors += [f"{run_dir}: array over 4,096 bits outside a RAM wrapper, shrunk: {name}, {array}"
               for name, array in zip(names, arrays)]

    macros = ", ".join(f"{count} x {name}" for name, count in fields["macro"]) or "none"
    worst = f"{fields['start']} -> {fields['end']}" if "start" in fields else "no constrained path"
    row = (build, unit, short(commit), style, fields["cells"], macros, fields["slack"],
           worst)
    return commit, [row] + read_groups(sta_dir / "groups.txt")


def main():
    parser = argparse.ArgumentParser(description="Check synthesis runs and print their table.")
    parser.add_argument("runs", nargs="*", type=Path, help="run folders, build/synth/<build>/<unit>")
    parser.add_argument("--mixed-commits", action="store_true",
                        help="allow runs on different or uncommitted RTL, for a partial look")
    args = parser.parse_args()

    rows = []
    commits = {}
    errors = [] if args.runs else ["no synthesis run named"]
    try:
        period = read_period()
    except ValueError as error:
        errors.append(str(error))
        period = None
    for run_dir in args.runs if period is not None else []:
        try:
            commit, run_rows = check_run(run_dir, period, errors)
            commits.setdefault(commit, []).append(run_dir)
            rows += run_rows
        except (ValueError, OSError) as error:
            errors.append(str(error))

    # One RTL commit
    clean = [commit for commit in commits if not commit.endswith("-dirty")]
    if len(commits) == 1 and clean:
        print(f"RTL commit {clean[0]}")
    elif commits:
        listing = ", ".join(f"{short(commit)} ({len(runs)} run{'s' * (len(runs) > 1)})"
                            for commit, runs in commits.items())
        if args.mixed_commits:
            print(f"Mixed RTL commits, not a one-commit table: {listing}")
        else:
            errors.append(f"runs are not on one committed RTL: {listing} "
                          "(--mixed-commits for a partial look)")

    header = ("build", "unit", "rtl", "synthesis", "cells", "macros", "slack (ps)", "worst path")
    widths = [max(len(row[i]) for row in [header] + rows) for i in range(len(header))]
    for row in [header] + rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())

    for error in errors:
        print(f"FAIL {error}", file=sys.stderr)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
