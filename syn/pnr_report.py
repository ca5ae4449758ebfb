#!/usr/bin/env python3

import re
import sys
from pathlib import Path

NUMBER = r"-?\d+(?:\.\d+)?"
CORNERS = ("WC", "BC")
REQUIRED = ("unit", "cells", "core_area", "utilization", "unrouted")

SUMMARY_FORMS = {
    "unit": re.compile(r"emb_\w+"),
    "cells": re.compile(r"\d+"),
    "core_area": re.compile(NUMBER),
    "utilization": re.compile(NUMBER),
    "port_latency": re.compile(rf"(WC|BC) {NUMBER} {NUMBER}"),
    "unrouted": re.compile(r"\d+"),
    "macro": re.compile(r"(\S+) (\d+) (\d+)"),
    "slack": re.compile(rf"(WC|BC) (max|min) (?:none|({NUMBER}) ({NUMBER}) (\S+) (\S+))"),
}

DRC_FORMS = (
    re.compile(r"violation type: \S.*"),
    re.compile(r"\s+srcs:.*"),
    re.compile(r"\s+comment:.*"),
    re.compile(r"\s+bbox = .*"),
)
ROUTE_VIOLATIONS = re.compile(r"\[INFO DRT-\d+\]\s+Number of violations = (\d+)\.?")


def read_summary(path):
    fields = {"macro": [], "slack": {}, "port_latency": set()}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        key, _, value = line.partition(" ")
        form = SUMMARY_FORMS.get(key)
        match = form.fullmatch(value) if form else None
        if match is None:
            raise ValueError(f"{path}:{number}: unparsed line: {line!r}")
        if key == "macro":
            fields["macro"].append((match.group(1), int(match.group(2)), int(match.group(3))))
        elif key == "port_latency":
            if match.group(1) in fields["port_latency"]:
                raise ValueError(f"{path}:{number}: repeated port_latency {match.group(1)}")
            fields["port_latency"].add(match.group(1))
        elif key == "slack":
            corner, min_max, wns, tns, start, end = match.groups()
            if (corner, min_max) in fields["slack"]:
                raise ValueError(f"{path}:{number}: repeated slack {corner} {min_max}")
            fields["slack"][corner, min_max] = (wns, tns, start, end)
        elif key in fields:
            raise ValueError(f"{path}:{number}: repeated {key}")
        else:
            fields[key] = value
    missing = [key for key in REQUIRED if key not in fields]
    missing += [f"port_latency {corner}" for corner in CORNERS
                if corner not in fields["port_latency"]]
    missing += [f"slack {corner} {min_max}" for corner in CORNERS for min_max in ("max", "min")
                if (corner, min_max) not in fields["slack"]]
    if missing:
        raise ValueError(f"{path}: missing {', '.join(missing)}")
    return fields


def count_drc(report, log):
    if not report.is_file():
        raise ValueError(f"{report}: no DRC report of the detailed router")
    violations = 0
    for number, line in enumerate(report.read_text().splitlines(), 1):
        if not line.strip():
            continue
        if not any(form.fullmatch(line) for form in DRC_FORMS):
            raise ValueError(f"{report}:{number}: unparsed line: {line!r}")
        violations += line.startswith("violation type:")

    # The router's last count must agree with its report, so that a report left over from an
    # earlier iteration is not read as the final one.
    counts = ROUTE_VIOLATIONS.findall(log.read_text()) if log.is_file() else []
    if not counts:
        raise ValueError(f"{log}: no violation count of the detailed router")
    if int(counts[-1]) != violations:
        raise ValueError(f"{log}: last violation count {counts[-1]} against {violations} "
                         f"in {report.name}")
    return violations


def read_commit(run_dir):
    commit_file = run_dir / "rtl_commit.txt"
    if not commit_file.is_file():
        raise ValueError(f"{run_dir}: no RTL commit")
    commit = commit_file.read_text().strip()
    if not re.fullmatch(r"[0-9a-f]{7,40}(-dirty)?", commit):
        raise ValueError(f"{commit_file}:1: unparsed line: {commit!r}")
    return commit


def check_run(run_dir, errors):
    commit = read_commit(run_dir)
    summary = run_dir / "summary.txt"
    if not summary.is_file():
        raise ValueError(f"{run_dir}: no layout summary (the flow or its timing did not finish)")
    fields = read_summary(summary)
    unit = fields["unit"]
    if unit != run_dir.name:
        raise ValueError(f"{summary}: unit {unit} in the folder of {run_dir.name}")

    base = ("asap7", unit, "base")
    drc = count_drc(run_dir.joinpath("reports", *base, "5_route_drc.rpt"),
                    run_dir.joinpath("logs", *base, "5_2_route.log"))
    if drc:
        errors.append(f"{run_dir}: {drc} DRC violations after detailed routing")
    if int(fields["unrouted"]):
        errors.append(f"{run_dir}: {fields['unrouted']} signal nets without a routed wire")

    for (corner, min_max), (wns, tns, start, end) in sorted(fields["slack"].items()):
        check = "setup" if min_max == "max" else "hold"
        if wns is None:
            errors.append(f"{run_dir}: no constrained {check} path at {corner}")
        elif float(wns) < 0:
            errors.append(f"{run_dir}: negative {check} slack {wns} ps at {corner} "
                          f"(TNS {tns} ps), {start} -> {end}")

    total = sum(count for _, count, _ in fields["macro"])
    placed = sum(count for _, _, count in fields["macro"])
    if placed != total:
        errors.append(f"{run_dir}: {placed} of {total} macros placed")

    def slack(corner, min_max, index=0):
        value = fields["slack"][corner, min_max][index]
        return value if value is not None else "none"

    return (unit, commit, fields["cells"], fields["core_area"], fields["utilization"],
            f"{placed}/{total}", slack("WC", "max"), slack("WC", "max", 1),
            slack("BC", "min"), slack("BC", "max"), slack("WC", "min"), str(drc))


def main(run_dirs):
    rows = []
    errors = [] if run_dirs else ["no layout run named"]
    for run_dir in map(Path, run_dirs):
        try:
            rows.append(check_run(run_dir, errors))
        except ValueError as error:
            errors.append(str(error))

    header = ("unit", "rtl", "cells", "core (um2)", "util (%)", "macros placed",
              "setup WNS WC", "setup TNS WC", "hold WNS BC", "setup WNS BC", "hold WNS WC",
              "DRC")
    widths = [max(len(row[i]) for row in [header] + rows) for i in range(len(header))]
    for row in [header] + rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())

    for error in errors:
        print(f"FAIL {error}", file=sys.stderr)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
