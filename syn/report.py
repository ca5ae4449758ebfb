#!/usr/bin/env python3

import re
import sys
from pathlib import Path

REQUIRED = ("unit", "build", "period", "cells", "slack", "start", "end", "tns")
NUMBER = r"-?\d+(\.\d+)?"

SUMMARY_FORMS = {
    "unit": re.compile(r"emb_\w+"),
    "build": re.compile(r"large|small"),
    "period": re.compile(NUMBER),
    "cells": re.compile(r"\d+"),
    "macro": re.compile(r"(fake\w+) (\d+)"),
    "slack": re.compile(NUMBER),
    "start": re.compile(r"\S+"),
    "end": re.compile(r"\S+"),
    "tns": re.compile(NUMBER),
}
GROUP_FORM = re.compile(rf"(\S+) (\d+) (?:none|({NUMBER}) (\S+) (\S+))")


def read_summary(path):
    fields = {"macro": []}
    for number, line in enumerate(path.read_text().splitlines(), 1):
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
    missing = [key for key in REQUIRED if key not in fields]
    if missing:
        raise ValueError(f"{path}: missing {', '.join(missing)}")
    return fields


def read_groups(path):
    groups = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = GROUP_FORM.fullmatch(line)
        if match is None:
            raise ValueError(f"{path}:{number}: unparsed line: {line!r}")
        prefix, cells, slack, _, start, end = match.groups()
        path_text = f"{start} -> {end}" if slack else "no constrained path"
        groups.append(("", f"  {prefix}", "", "", cells, "", slack or "", path_text))
    return groups


def read_mocked(path):
    arrays = []
    lines = path.read_text().splitlines()
    for number in range(0, len(lines), 3):
        block = lines[number:number + 3]
        module = re.fullmatch(r"(\S+):", block[0])
        width = re.fullmatch(r"  width: (\d+)", block[1]) if len(block) > 1 else None
        size = re.fullmatch(r"  size: (\d+)", block[2]) if len(block) > 2 else None
        if not (module and width and size):
            raise ValueError(f"{path}:{number + 1}: unparsed lines: {block!r}")
        arrays.append(f"{size.group(1)} words x {width.group(1)} bits")
    return arrays


def read_setup(run_dir):
    commit_file = run_dir / "rtl_commit.txt"
    config_file = run_dir / "config.mk"
    if not commit_file.is_file() or not config_file.is_file():
        raise ValueError(f"{run_dir}: no RTL commit or run config")
    commit = commit_file.read_text().strip()
    if not re.fullmatch(r"[0-9a-f]{7,40}(-dirty)?", commit):
        raise ValueError(f"{commit_file}:1: unparsed line: {commit!r}")
    hierarchical = re.search(r"^export SYNTH_HIERARCHICAL = 1$", config_file.read_text(), re.M)
    return commit, "hierarchical" if hierarchical else "flat"


def check_run(run_dir, errors):
    commit, style = read_setup(run_dir)
    sta_dir = run_dir / "sta"
    summary = sta_dir / "summary.txt"
    if not summary.is_file():
        errors.append(f"{run_dir}: no timing summary (synthesis or STA did not finish)")
        return []
    fields = read_summary(summary)
    if float(fields["slack"]) < 0:
        errors.append(f"{run_dir}: negative slack {fields['slack']} ps, "
                      f"{fields['start']} -> {fields['end']}")

    check = sta_dir / "check_setup.rpt"
    if not check.is_file():
        errors.append(f"{run_dir}: no check_setup report")
    else:
        errors += [f"{check}: {line}" for line in check.read_text().splitlines() if line.strip()]

    mocked = run_dir / "reports" / "asap7" / fields["unit"] / "base" / "synth_mocked_memories.txt"
    if not mocked.is_file():
        errors.append(f"{run_dir}: no list of shrunk arrays")
    else:
        arrays = read_mocked(mocked)
        log = run_dir / "logs" / "asap7" / fields["unit"] / "base" / "1_2_yosys.log"
        text = log.read_text() if log.is_file() else ""
        names = re.findall(r"^Shrunk memory (\S+) from \d+ rows to 1$", text, re.M)
        if len(names) != len(arrays):
            errors.append(f"{log}: {len(names)} shrunk arrays named against {len(arrays)} listed")
        errors += [f"{run_dir}: array over 4,096 bits outside a RAM wrapper, shrunk: {name}, {array}"
                   for name, array in zip(names, arrays)]

    groups = sta_dir / "groups.txt"
    if not groups.is_file():
        errors.append(f"{run_dir}: no submodule report")
        return []
    macros = ", ".join(f"{count} x {name}" for name, count in fields["macro"]) or "none"
    row = (fields["build"], fields["unit"], commit, style, fields["cells"], macros,
           fields["slack"], f"{fields['start']} -> {fields['end']}")
    return [row] + read_groups(groups)


def main(run_dirs):
    rows = []
    errors = [] if run_dirs else ["no synthesis run named"]
    for run_dir in map(Path, run_dirs):
        try:
            rows += check_run(run_dir, errors)
        except ValueError as error:
            errors.append(str(error))

    header = ("build", "unit", "rtl", "synthesis", "cells", "macros", "slack (ps)", "worst path")
    widths = [max(len(row[i]) for row in [header] + rows) for i in range(len(header))]
    for row in [header] + rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())

    for error in errors:
        print(f"FAIL {error}", file=sys.stderr)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
