#!/usr/bin/env python3
import argparse
import collections
import concurrent.futures
import glob
import os
import shutil
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
LINE_TARGET = 0.90
# Only the RTL is measured, so the testbench's own files are left out.
# Toggle points are left out unless asked for, because the targets are line and branch points.
COV_FLAGS = ["--coverage-line", "--coverage-user", "+define+EMB_COVERAGE", "dv/coverage.vlt"]
UNIT_TARGETS = ["red", "rob", "rc", "bwd", "opt", "cqjob"]
UNIT_DIR = os.path.join("build", "cov-unit")
REASONS = os.path.join("dv", "coverage_reasons.txt")

# Units as the design is split, keyed by the second word of the file name
UNIT_NAMES = {
    "bwd": "emb_bwd", "bxp": "emb_bxp", "cq": "emb_cq", "crd": "emb_crd_arb", "csr": "emb_csr",
    "ctl": "emb_ctl", "deq": "emb_deq", "fence": "emb_fence", "idx": "emb_idx", "opt": "emb_opt",
    "out": "emb_out", "rc": "emb_rc", "rd": "emb_rd", "red": "emb_red", "rob": "emb_rob",
    "slice": "emb_slice", "tdt": "emb_tdt", "top": "emb_top", "common": "common", "fp": "fp",
}


def cov_dir(build_name):
    return os.path.join(ROOT, "build", f"cov-{build_name}")


def build(build_name, jobs, toggle, keep):
    # The make test build with the coverage flags added: the same compile units, and the file
    # of the testbench's initial block at -O0 through the same makefile overrides.
    # Data and results of an earlier binary are dropped unless they are to be merged with the new.
    for sub in ("obj",) + (() if keep else ("data", "logs")):
        if os.path.isdir(os.path.join(cov_dir(build_name), sub)):
            shutil.rmtree(os.path.join(cov_dir(build_name), sub))
    for name in () if keep else ("runs.tsv", "run_time.txt", "build_time.txt"):
        if os.path.exists(os.path.join(cov_dir(build_name), name)):
            os.remove(os.path.join(cov_dir(build_name), name))
    obj = os.path.join(cov_dir(build_name), "obj")
    os.makedirs(obj)
    cmd = [
        "verilator", "--main", "--exe", "--timing", "--assert", "--top-module", "emb_tb",
        "--x-assign", "unique", "--x-initial", "unique",
        "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-TIMESCALEMOD",
        "--output-split", "10000", "--output-split-cfuncs", "1000",
        "--output-groups", str(run_tests.OUTPUT_GROUPS),
        "-j", str(jobs), "-Mdir", obj, "-o", "Vemb_tb",
        "-CFLAGS", f"-I{ROOT}/dv/model",
        "+incdir+dv/tb", "+incdir+dv/tests", "+incdir+dv/model",
    ] + COV_FLAGS + (["--coverage-toggle"] if toggle else [])
    cmd += run_tests.file_list(build_name) + run_tests.TB_FILES + run_tests.C_FILES
    log = os.path.join(cov_dir(build_name), "build.log")
    start = time.time()
    with open(log, "w") as f:
        ok = subprocess.run(cmd, cwd=ROOT, stdout=f, stderr=subprocess.STDOUT).returncode == 0
        verilated = time.time()
        if ok:
            run_tests.write_opt_makefile(obj, "-O1")
            make = ["make", "-C", obj, "-f", "Vemb_tb.mk", "-f", run_tests.OPT_MAKEFILE, "-j", str(jobs), "Vemb_tb"]
            f.write(" ".join(make) + "\n")
            f.flush()
            ok = subprocess.run(make, cwd=ROOT, stdout=f, stderr=subprocess.STDOUT).returncode == 0
    rtl = subprocess.run(["git", "log", "-1", "--format=%h", "--", "rtl"], cwd=ROOT, stdout=subprocess.PIPE,
                         text=True).stdout.strip()
    dirty = subprocess.run(["git", "status", "--porcelain", "rtl"], cwd=ROOT, stdout=subprocess.PIPE,
                           text=True).stdout.strip()
    times = (f"verilate {verilated - start:.0f} s, compile {time.time() - verilated:.0f} s, "
             f"RTL of commit {rtl}{' with local changes' if dirty else ''}")
    with open(os.path.join(cov_dir(build_name), "build_time.txt"), "a") as f:
        f.write(times + "\n")
    print(f"coverage build {build_name}: {'ok' if ok else 'FAILED'} ({times}, log {os.path.relpath(log, ROOT)})",
          flush=True)
    return ok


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
    start = time.time()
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
    return name, build_name, seed, passed, (out, code), os.path.exists(data), time.time() - start


# The unit testbenches are built by their own make targets, with coverage flags
# added by dv/coverage.mk when COV_UNIT is set. Each run writes one data file
# named after its top module into the unit's build directory.
def run_units(units, jobs, toggle):
    if os.path.isdir(os.path.join(ROOT, UNIT_DIR)):
        shutil.rmtree(os.path.join(ROOT, UNIT_DIR))
    ok = True
    for unit in units:
        start = time.time()
        cmd = ["make", "-s", f"test-unit-{unit}", "COV_UNIT=1", f"COV_TOGGLE={1 if toggle else ''}",
               f"UNIT_DIR={UNIT_DIR}", f"UNIT_JOBS={jobs}",
               "UNIT_PLUSARGS=+verilator+coverage+file+$$dir/$(2).dat"]
        result = subprocess.run(cmd, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
        out = result.stdout.decode(errors="replace")
        with open(os.path.join(ROOT, UNIT_DIR, f"{unit}.log"), "w") as f:
            f.write(out)
        state = "PASS" if result.returncode == 0 else "FAIL"
        print(f"{state} unit {unit:19} both  {time.time() - start:7.1f} s", flush=True)
        with open(os.path.join(ROOT, UNIT_DIR, "units.tsv"), "a") as f:
            f.write(f"{state}\t{unit}\t{time.time() - start:.0f}\n")
        if result.returncode != 0:
            ok = False
            print("\n".join("  " + line for line in out.splitlines() if line.startswith(("FAIL", "KNOWN"))))
        for build_name in ("large", "small"):
            if not [d for d in glob.glob(os.path.join(ROOT, UNIT_DIR, f"{unit}-{build_name}", "*.dat"))
                    if not d.endswith("__verFiles.dat")]:
                print(f"FAIL unit {unit} {build_name}: no coverage data")
                ok = False
    return ok


def parse(path):
    # Points are read one at a time, because a toggle build writes millions of them.
    empty = True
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
            empty = False
            yield fields, int(count)
    if empty:
        sys.exit(f"{path}: no coverage points")


def unit_of(path):
    rel = os.path.relpath(path, ROOT) if os.path.isabs(path) else os.path.normpath(path)
    if not rel.startswith("rtl/"):
        return None
    parts = rel.split("/")
    if parts[1] in ("common", "fp"):
        return parts[1]
    if parts[1] == "include":
        return None
    base = os.path.splitext(parts[-1])[0]
    words = base.split("_")
    return words[1] if len(words) > 1 and words[0] == "emb" else base


def summarize(points):
    # A point of a module counts once, hit when any instance of the module hit it.
    rtl = {}
    bins = collections.Counter()
    for fields, count in points:
        kind = fields.get("t", "")
        if kind == "covergroup":
            bins[fields.get("h", "?")] += count
            continue
        unit = unit_of(fields.get("f", ""))
        if unit is None or kind not in ("line", "branch", "toggle"):
            continue
        key = (kind, fields.get("f"), fields.get("l"), fields.get("n"), fields.get("o"))
        rtl[key] = rtl.get(key, 0) + count
    units = collections.defaultdict(collections.Counter)
    missed_lines = collections.defaultdict(list)
    for (kind, path, line, column, comment), count in rtl.items():
        unit = unit_of(path)
        units[unit][kind + "_total"] += 1
        units[unit][kind + "_hit"] += count > 0
        if kind == "line" and count == 0:
            missed_lines[unit].append((os.path.relpath(path, ROOT) if os.path.isabs(path) else path,
                                       int(line), comment))
    return units, bins, missed_lines


def percent(c, kind):
    return 100.0 * c[kind + "_hit"] / max(1, c[kind + "_total"])


def cell(c, kind):
    # Units made only of wiring, such as emb_top, have toggle points and no line points.
    if not c[kind + "_total"]:
        return f"{'none':>22}"
    return f"{c[kind + '_hit']:>7}/{c[kind + '_total']:<7} {percent(c, kind):5.1f}%"


def read_reasons(build_name):
    # kind, build, item, reason: a bin name, or a line group as path:first-last
    bins, lines = {}, []
    path = os.path.join(ROOT, REASONS)
    if not os.path.exists(path):
        sys.exit(f"{REASONS} is missing")
    with open(path) as f:
        for number, line in enumerate(f, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split(None, 3)
            if len(fields) < 4 or fields[0] not in ("bin", "line") or fields[1] not in ("large", "small", "both"):
                sys.exit(f"{REASONS}:{number}: cannot parse '{line.rstrip()}'")
            if fields[1] not in ("both", build_name):
                continue
            if fields[0] == "bin":
                bins[fields[2]] = fields[3].strip()
                continue
            file_name, _, span = fields[2].rpartition(":")
            first, _, last = span.partition("-")
            if not file_name or not first.isdigit() or (last and not last.isdigit()):
                sys.exit(f"{REASONS}:{number}: cannot parse the line group '{fields[2]}'")
            lines.append((file_name, int(first), int(last or first), fields[2], fields[3].strip()))
    return bins, lines


def line_groups(missed):
    # Missed lines of one file that follow each other form a group.
    groups = []
    for path, line, _ in sorted(missed):
        if groups and groups[-1][0] == path and line - groups[-1][2] <= 2:
            groups[-1][2] = line
        else:
            groups.append([path, line, line])
    return groups


def report(build_name, points, out):
    units, bins, missed_lines = summarize(points)
    bin_reasons, line_reasons = read_reasons(build_name)
    out.append(f"{build_name} build: points hit / total per unit")
    out.append("")
    kinds = ("line", "branch") + (("toggle",) if any(c["toggle_total"] for c in units.values()) else ())
    out.append(f"{'unit':12} " + " ".join(f"{k:>21}" for k in kinds))
    total = collections.Counter()
    low = []
    for unit in sorted(units):
        c = units[unit]
        total.update(c)
        out.append(f"{UNIT_NAMES.get(unit, unit):12} " + " ".join(cell(c, k) for k in kinds))
        if c["line_hit"] < LINE_TARGET * c["line_total"] or \
                c["branch_hit"] < LINE_TARGET * c["branch_total"]:
            low.append(UNIT_NAMES.get(unit, unit))
    out.append(f"{'all':12} " + " ".join(cell(total, k) for k in kinds))
    if "toggle" in kinds:
        out.append("Toggle points are reported and have no target.")
    out.append("")
    # Missed line groups, with the reasons given for them
    groups = [g for unit in sorted(units) for g in line_groups(missed_lines[unit])]
    out.append(f"{build_name} build: {len(groups)} groups of missed line points")
    out.append("")
    for path, first, last in groups:
        span = f"{path}:{first}" + (f"-{last}" if last != first else "")
        why = [r[4] for r in line_reasons if r[0] == path and r[1] <= first and last <= r[2]]
        out.append(f"  {span}")
        out.append(f"       {why[0] if why else 'no reason given'}")
    out.append("")

    missed = sorted(name for name, count in bins.items() if count == 0)
    waived = [name for name in missed if name in bin_reasons]
    out.append(f"{build_name} build: functional bins, {len(bins) - len(missed)} of {len(bins)} hit, "
               f"{len(waived)} of the {len(missed)} missed with a reason in {REASONS}")
    out.append("")
    for name in sorted(bins):
        state = "hit " if bins[name] else "WHY " if name in bin_reasons else "MISS"
        out.append(f"  {state} {name:66} {bins[name]}")
        if not bins[name] and name in bin_reasons:
            out.append(f"       {bin_reasons[name]}")
    stale = sorted(name for name in bin_reasons if bins.get(name))
    unknown = sorted(name for name in bin_reasons if name not in bins)
    for name in stale:
        out.append(f"  reason given for a bin that was hit: {name}")
    for name in unknown:
        out.append(f"  reason given for a bin that is not in the data: {name}")
    out.append("")
    print(f"METRIC coverage_line_{build_name} {total['line_hit'] / max(1, total['line_total']):.3f} {LINE_TARGET}")
    print(f"METRIC coverage_branch_{build_name} {total['branch_hit'] / max(1, total['branch_total']):.3f} {LINE_TARGET}")
    print(f"METRIC coverage_bins_missed_{build_name} {len(missed) - len(waived)} 0")
    if low:
        print(f"{build_name}: line or branch coverage under {LINE_TARGET:.0%} in {', '.join(low)}")
    if not bins:
        print(f"{build_name}: no functional bins in the data")
    with open(os.path.join(cov_dir(build_name), "missed_lines.txt"), "w") as f:
        for unit in sorted(missed_lines):
            for path, line, comment in sorted(missed_lines[unit]):
                f.write(f"{path}:{line} {comment}\n")
    return not low and len(missed) == len(waived) and bins


def read_lines(path):
    if not os.path.exists(path):
        return []
    with open(path) as f:
        return [line.rstrip("\n") for line in f if line.strip()]


def run_summary(build_name):
    # Build and run times, and every run that did not pass, as the run phases recorded them.
    out = []
    for line in read_lines(os.path.join(cov_dir(build_name), "build_time.txt")):
        out.append(f"  coverage build: {line}")
    for line in read_lines(os.path.join(cov_dir(build_name), "run_time.txt")):
        out.append(f"  top-level runs: {line}")
    # A test run again on a later binary counts with its last result.
    last = {}
    for line in read_lines(os.path.join(cov_dir(build_name), "runs.tsv")):
        fields = line.split("\t")
        last[(fields[1], fields[2])] = fields
    results = sorted(last.values(), key=lambda r: (r[1], int(r[2])))
    states = collections.Counter(r[0] for r in results)
    out.append("  top-level results: " + (", ".join(f"{states[k]} {k}" for k in sorted(states)) or "none recorded"))
    for r in results:
        if r[0] != "PASS":
            out.append(f"    {r[0]} {r[1]} seed {r[2]}")
    units = [line.split("\t") for line in read_lines(os.path.join(ROOT, UNIT_DIR, "units.tsv"))]
    if units:
        out.append("  unit testbenches (both builds): " + ", ".join(f"{u[1]} {u[0]} {u[2]} s" for u in units))
    out.append("")
    return out


def merge(build_name, data, jobs):
    # verilator_coverage reads one file at a time, about 20 s for a toggle run of the large
    # build, so the files are merged in parts side by side and the parts then merged.
    os.makedirs(cov_dir(build_name), exist_ok=True)
    merged = os.path.join(cov_dir(build_name), "merged.dat")
    parts = [data[i::jobs] for i in range(max(1, jobs)) if data[i::jobs]]
    names = [os.path.join(cov_dir(build_name), f"merged_part{i}.dat") for i in range(len(parts))]

    def write(target, sources):
        subprocess.run(["verilator_coverage", "--write", target] + sources, cwd=ROOT, check=True,
                       stdout=subprocess.DEVNULL)

    with concurrent.futures.ThreadPoolExecutor(len(parts)) as pool:
        list(pool.map(write, names, parts))
    write(merged, names)
    for name in names:
        os.remove(name)
    return merged


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="both", choices=["large", "small", "both"])
    parser.add_argument("--list", default="dv/tests/tests.list")
    parser.add_argument("--only", default=None)
    parser.add_argument("--no-build", action="store_true")
    parser.add_argument("--build-only", action="store_true")
    parser.add_argument("--units", action="store_true", help="run the unit testbenches too")
    parser.add_argument("--units-only", action="store_true", help="run only the unit testbenches")
    parser.add_argument("--report-only", action="store_true", help="merge and report the data already written")
    parser.add_argument("--report", default=None, help="also write the report to this file")
    parser.add_argument("--toggle", action="store_true", help="add toggle coverage")
    parser.add_argument("--keep", action="store_true", help="keep the data of the previous binary")
    parser.add_argument("-j", type=int, default=3)
    args = parser.parse_args()

    builds = ["large", "small"] if args.build == "both" else [args.build]
    runs = [r for r in run_tests.read_list(os.path.join(ROOT, args.list)) if r[1] in builds]
    if args.only:
        names = set(args.only.split(","))
        runs = [r for r in runs if r[0] in names]
    known = run_tests.read_known(os.path.join(ROOT, "dv/tests/known_issues.list"))
    ok = True

    if not args.no_build and not args.report_only and not args.units_only:
        for b in builds:
            if not build(b, args.j, args.toggle, args.keep):
                return 1
    if args.build_only:
        return 0

    if not args.report_only:
        if args.units or args.units_only:
            ok = run_units(UNIT_TARGETS, args.j, args.toggle) and ok
        if not args.units_only:
            for b in builds:
                for sub in ("data", "logs"):
                    os.makedirs(os.path.join(cov_dir(b), sub), exist_ok=True)
            start = time.time()
            with concurrent.futures.ThreadPoolExecutor(max(1, args.j)) as pool:
                for name, b, seed, passed, (out, code), wrote, seconds in pool.map(lambda r: run_one(*r), runs):
                    entry = run_tests.is_known(known, name, b, seed)
                    why = entry and not passed and run_tests.excuse(out, code, entry) is None
                    state = "PASS" if passed else "KNOWN" if why else "FAIL"
                    if not wrote:
                        state = "NODATA"
                    print(f"{state} {name:24} {b:5} seed {seed:<4} {seconds:7.1f} s"
                          + ("" if wrote else "  no coverage data"), flush=True)
                    with open(os.path.join(cov_dir(b), "runs.tsv"), "a") as f:
                        f.write(f"{state}\t{name}\t{seed}\t{seconds:.0f}\n")
                    if not wrote or (not passed and not why):
                        ok = False
            for b in builds:
                with open(os.path.join(cov_dir(b), "run_time.txt"), "a") as f:
                    f.write(f"{sum(1 for r in runs if r[1] == b)} runs at -j {args.j}, "
                            f"{time.time() - start:.0f} s for the {'two builds' if len(builds) > 1 else 'build'}\n")

    # Merge whatever data each build has: top-level runs and unit testbenches.
    text = []
    for b in builds:
        data = sorted(glob.glob(os.path.join(cov_dir(b), "data", "*.dat")))
        data += sorted(d for d in glob.glob(os.path.join(ROOT, UNIT_DIR, f"*-{b}", "*.dat"))
                       if not d.endswith("__verFiles.dat"))
        if not data:
            print(f"{b}: no coverage data")
            return 1
        merged = merge(b, data, args.j)
        tops = sum(1 for d in data if "/data/" in d)
        text.append(f"{b} build: {tops} top-level runs and {len(data) - tops} unit testbench runs merged")
        if not tops:
            # Units that no unit testbench reaches are then missing from the table, not passed.
            text.append(f"{b} build: no top-level run, so the figures below cover only the units "
                        f"of the unit testbenches, and the build fails its targets")
            ok = ok and args.units_only
        text.append("")
        summary = run_summary(b)
        text += summary
        if any(line.startswith(("    FAIL", "    NODATA")) for line in summary):
            ok = False
        ok = bool(report(b, parse(merged), text)) and ok
    print("\n".join(text))
    if args.report:
        head = subprocess.run(["git", "rev-parse", "--short", "HEAD"], cwd=ROOT, stdout=subprocess.PIPE,
                              text=True).stdout.strip()
        dirty = subprocess.run(["git", "status", "--porcelain", "rtl"], cwd=ROOT, stdout=subprocess.PIPE,
                               text=True).stdout.strip()
        rtl = subprocess.run(["git", "log", "-1", "--format=%h", "--", "rtl"], cwd=ROOT, stdout=subprocess.PIPE,
                             text=True).stdout.strip()
        with open(os.path.join(ROOT, args.report), "w") as f:
            f.write(f"Written by dv/coverage.py (make coverage) on commit {head}, whose RTL is that of commit "
                    f"{rtl}{' with local changes' if dirty else ''}. Do not edit. Each coverage build line "
                    f"names the RTL it was built from.\n\n")
            f.write("\n".join(text) + "\n")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
