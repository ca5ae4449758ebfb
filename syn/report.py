#!/usr/bin/env python3

import re
import sys
from pathlib import Path

REQUIRED = ("unit", "build", "period", "cells", "slack", "start", "end", "tns")

LINE_FORMS = {
    "unit": re.compile(r"emb_\w+"),
    "build": re.compile(r"large|small"),
    "period": re.compile(r"\d+(\.\d+)?"),
    "cells": re.compile(r"\d+"),
    "macro": re.compile(r"(fake\w+) (\d+)"),
    "slack": re.compile(r"-?\d+(\.\d+)?"),
    "start": re.compile(r"\S+"),
    "end": re.compile(r"\S+"),
    "tns": re.compile(r"-?\d+(\.\d+)?"),
}


def read_summary(path):
    fields = {"macro": []}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        key, _, value = line.partition(" ")
        form = LINE_FORMS.get(key)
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


def main(run_dirs):
    rows = []
    errors = []
    for run_dir in map(Path, run_dirs):
        summary = run_dir / "sta" / "summary.txt"
        if not summary.is_file():
            errors.append(f"{run_dir}: no timing summary (synthesis or STA did not finish)")
            continue
        try:
            fields = read_summary(summary)
        except ValueError as error:
            errors.append(str(error))
            continue
        check = run_dir / "sta" / "check_setup.rpt"
        if not check.is_file():
            errors.append(f"{run_dir}: no check_setup report")
        else:
            errors += [f"{check}: {line}" for line in check.read_text().splitlines() if line.strip()]
        if float(fields["slack"]) < 0:
            errors.append(f"{run_dir}: negative slack {fields['slack']} ps")
        rows.append(fields)

    header = ("build", "unit", "cells", "macros", "slack (ps)", "worst path")
    table = []
    for fields in rows:
        macros = ", ".join(f"{count} x {name}" for name, count in fields["macro"]) or "none"
        path = f"{fields['start']} -> {fields['end']}"
        table.append((fields["build"], fields["unit"], fields["cells"], macros, fields["slack"], path))
    widths = [max(len(row[i]) for row in [header] + table) for i in range(len(header))]
    for row in [header] + table:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())

    for error in errors:
        print(f"FAIL {error}", file=sys.stderr)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
