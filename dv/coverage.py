#!/usr/bin/env python3
import argparse
import collections
import concurrent.futures
import glob
import os
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
LINE_TARGET = 0.90
COV_FLAGS = ["--coverage-line", "--coverage-toggle", "--coverage-user", "+define+EMB_COVERAGE"]


def cov_dir(build_name):
    return os.path.join(ROOT, "build", f"cov-{build_name}")


def build(build_name, jobs):
    obj = os.path.join(cov_dir(build_name), "obj")
    os.makedirs(obj, exist_ok=True)
    cmd = [
        "verilator", "--binary", "--timing", "--assert", "--top-module", "emb_tb",
        "--x-assign", "unique", "--x-initial", "unique",
        "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-TIMESCALEMOD",
        "--output-split", "10000", "--output-split-cfuncs", "1000",
        "-j", str(jobs), "-Mdir", obj, "-o", "Vemb_tb",
        "-CFLAGS", f"-I{ROOT}/dv/model",
        "-MAKEFLAGS", "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0",
        "+incdir+dv/tb", "+incdir+dv/tests", "+incdir+dv/model",
    ] + COV_FLAGS
    cmd += run_tests.file_list(build_name) + run_tests.TB_FILES + run_tests.C_FILES
    log = os.path.join(cov_dir(build_name), "build.log")
    start = time.time()
    with open(log, "w") as f:
        result = subprocess.run(cmd, cwd=ROOT, stdout=f, stderr=subprocess.STDOUT)
    print(f"coverage build {build_name}: {'ok' if result.returncode == 0 else 'FAILED'} "
          f"({time.time() - start:.0f} s, log {os.path.relpath(log, ROOT)})", flush=True)
    return result.returncode == 0


def run_one(name, build_name, seed, extra):
    binary = os.path.join(cov_dir(build_name), "obj", "Vemb_tb")
    data = os.path.join(cov_dir(build_name), "data", f"{name}_{seed}.dat")
    if os.path.exists(data):
        os.remove(data)
    args = [binary, f"+test={name}", f"+seed={seed}", "+verilator+rand+reset+2",
            f"+verilator+seed+{seed}", f"+verilator+coverage+file+{data}"] + extra
    if any(a.startswith("+test=") for a in extra):
        args = [a for a in args if a != f"+test={name}"]
    log = os.path.join(cov_dir(build_name), "logs", f"{name}_{seed}.log")
    try:
        result = subprocess.run(args, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                timeout=run_tests.RUN_TIMEOUT)
        out = result.stdout.decode(errors="replace")
        code = result.returncode
    except subprocess.TimeoutExpired as e:
        out = (e.stdout or b"").decode(errors="replace") + "\nwall-clock time-out\n"
        code = -1
    with open(log, "w") as f:
        f.write(out)
    verdict = [line for line in out.splitlines() if line.startswith(("PASS ", "FAIL "))]
    passed = code == 0 and len(verdict) == 1 and verdict[0].startswith("PASS ")
    return name, build_name, seed, passed, os.path.exists(data)


def parse(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as f:
        for line in f:
            if not line.startswith("C '"):
                continue
            key, count = line[3:].rstrip("\n").rsplit("' ", 1)
            fields = {}
            for item in key.split("\x01"):
                if "\x02" in item:
                    k, v = item.split("\x02", 1)
                    fields[k] = v
            points.append((fields, int(count)))
    if not points:
        sys.exit(f"{path}: no coverage points")
    return points


def unit_of(path):
    rel = os.path.relpath(path, ROOT) if os.path.isabs(path) else os.path.normpath(path)
    if not rel.startswith("rtl/"):
        return None
    parts = rel.split("/")
    if parts[1] in ("common", "fp", "include"):
        return parts[1]
    base = os.path.splitext(parts[-1])[0]
    words = base.split("_")
    return words[1] if len(words) > 1 and words[0] == "emb" else base


def report(build_name, points):
    units = collections.defaultdict(lambda: collections.Counter())
    bins = []
    for fields, count in points:
        kind = fields.get("t", "")
        if kind == "covergroup":
            bins.append((fields.get("h", "?"), count))
            continue
        unit = unit_of(fields.get("f", ""))
        if unit is None or kind not in ("line", "branch", "toggle"):
            continue
        units[unit][kind + "_total"] += 1
        units[unit][kind + "_hit"] += count > 0
    print(f"\n{build_name} build: RTL points hit / total per unit")
    print(f"{'unit':10} {'line':>17} {'branch':>17} {'toggle':>19}")
    total = collections.Counter()
    for unit in sorted(units):
        c = units[unit]
        total.update(c)
        print(f"{unit:10} " + " ".join(
            f"{c[k + '_hit']:>6}/{c[k + '_total']:<6} {100.0 * c[k + '_hit'] / max(1, c[k + '_total']):5.1f}%"
            for k in ("line", "branch", "toggle")))
    print(f"{'all':10} " + " ".join(
        f"{total[k + '_hit']:>6}/{total[k + '_total']:<6} {100.0 * total[k + '_hit'] / max(1, total[k + '_total']):5.1f}%"
        for k in ("line", "branch", "toggle")))
    print(f"\n{build_name} build: functional bins (hits)")
    for name, count in sorted(bins):
        print(f"  {'HIT ' if count else 'MISS'} {name:60} {count}")
    line = total["line_hit"] / max(1, total["line_total"])
    branch = total["branch_hit"] / max(1, total["branch_total"])
    missed = sum(1 for _, count in bins if count == 0)
    print(f"METRIC coverage_line_{build_name} {line:.3f} {LINE_TARGET}")
    print(f"METRIC coverage_branch_{build_name} {branch:.3f} {LINE_TARGET}")
    print(f"METRIC coverage_bins_missed_{build_name} {missed} 0")
    return line >= LINE_TARGET and branch >= LINE_TARGET and missed == 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="both", choices=["large", "small", "both"])
    parser.add_argument("--list", default="dv/tests/tests.list")
    parser.add_argument("--only", default=None)
    parser.add_argument("--no-build", action="store_true")
    parser.add_argument("--build-only", action="store_true")
    parser.add_argument("--report-only", action="store_true", help="report the merged data already written")
    parser.add_argument("-j", type=int, default=3)
    args = parser.parse_args()

    builds = ["large", "small"] if args.build == "both" else [args.build]
    runs = [r for r in run_tests.read_list(os.path.join(ROOT, args.list)) if r[1] in builds]
    if args.only:
        names = set(args.only.split(","))
        runs = [r for r in runs if r[0] in names]
    known = run_tests.read_known(os.path.join(ROOT, "dv/tests/known_issues.list"))
    ok = True

    if not args.no_build and not args.report_only:
        for b in builds:
            if not build(b, args.j):
                return 1
    if args.build_only:
        return 0

    if not args.report_only:
        for b in builds:
            for sub in ("data", "logs"):
                os.makedirs(os.path.join(cov_dir(b), sub), exist_ok=True)
        with concurrent.futures.ThreadPoolExecutor(max(1, args.j)) as pool:
            for name, b, seed, passed, wrote in pool.map(lambda r: run_one(*r), runs):
                why = run_tests.is_known(known, name, b, seed)
                state = "PASS" if passed else "KNOWN" if why else "FAIL"
                print(f"{state} {name:24} {b:5} seed {seed}" + ("" if wrote else "  no coverage data"),
                      flush=True)
                if not wrote or (not passed and not why):
                    ok = False
        for b in builds:
            data = sorted(glob.glob(os.path.join(cov_dir(b), "data", "*.dat")))
            if not data:
                print(f"{b}: no coverage data")
                return 1
            merged = os.path.join(cov_dir(b), "merged.dat")
            subprocess.run(["verilator_coverage", "--write", merged] + data, cwd=ROOT, check=True)

    for b in builds:
        merged = os.path.join(cov_dir(b), "merged.dat")
        if not os.path.exists(merged):
            print(f"{b}: {os.path.relpath(merged, ROOT)} missing")
            return 1
        ok = report(b, parse(merged)) and ok
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
