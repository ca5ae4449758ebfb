#!/usr/bin/env python3
import argparse
import concurrent.futures
import filecmp
import glob
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TB_FILES = [
    "dv/tb/emb_dpi_pkg.sv",
    "dv/tb/emb_apb_drv.sv",
    "dv/tb/emb_axi_mem.sv",
    "dv/tb/emb_axis_sink.sv",
    "dv/tb/emb_tb_checks.sv",
    "dv/tb/emb_tb.sv",
    "dv/tb/emb_beside_mon.sv",
]
MONITOR_FILES = ["dv/tb/emb_beside_mon.sv"]  # reads signals inside the slices
C_FILES = ["dv/model/emb_model.c", "dv/model/emb_num.c"]
RUN_TIMEOUT = 1800
OUTPUT_GROUPS = 8
OPT_MAKEFILE = "emb_opt.mk"


def read_list(path):
    runs = []
    with open(path) as f:
        for number, line in enumerate(f, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            if len(fields) < 3 or fields[1] not in ("large", "small", "both"):
                sys.exit(f"{path}:{number}: cannot parse '{line}'")
            builds = ["large", "small"] if fields[1] == "both" else [fields[1]]
            for build in builds:
                for seed in fields[2].split(","):
                    runs.append((fields[0], build, int(seed), fields[3:]))
    return runs


ENTRY_KINDS = ("metric", "unreached")
TAGGED_ERROR = re.compile(r"ERROR: \[model @\d+\] \[(metric|unreached) (\w+)\] ")
COUNTED_FAIL = re.compile(r"FAIL test=\S+ seed=\d+ build=\w+: (\d+) errors, first: ")


def read_known(path):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path) as f:
        for number, line in enumerate(f, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 4)
            kind, _, tag = fields[3].partition(":") if len(fields) == 5 else ("", "", "")
            if (len(fields) < 5 or fields[1] not in ("large", "small", "both")
                    or not re.fullmatch(r"\d+(,\d+)*", fields[2]) or kind not in ENTRY_KINDS
                    or not re.fullmatch(r"\w+", tag)):
                sys.exit(f"{path}:{number}: cannot parse '{line}'")
            builds = ["large", "small"] if fields[1] == "both" else [fields[1]]
            for build in builds:
                for seed in fields[2].split(","):
                    key = (fields[0], build, int(seed))
                    if key in known:
                        sys.exit(f"{path}:{number}: {fields[0]} {build} seed {seed} is listed twice")
                    known[key] = (kind, tag, fields[4])
    return known


def is_known(known, name, build, seed):
    return known.get((name, build, int(seed)))


def failure_lines(out, code):
    lines = out.splitlines()
    found = [line for line in lines
             if line.startswith(("ERROR: ", "FAIL ")) or "%Error" in line or "%Fatal" in line
             or line == "wall-clock time-out"]
    if code != 0:
        found.append(f"exit code {code}")
    verdicts = sum(1 for line in lines if line.startswith(("PASS ", "FAIL ")))
    if verdicts != 1:
        found.append("no verdict" if verdicts == 0 else f"{verdicts} verdicts")
    return found


# Why a failed run is not the failure its entry names, or None when it is
def excuse(out, code, entry):
    lines = out.splitlines()
    verdicts = [line for line in lines if line.startswith(("PASS ", "FAIL "))]
    errors = [line for line in lines if line.startswith("ERROR: ")]
    counted = COUNTED_FAIL.match(verdicts[0]) if len(verdicts) == 1 else None
    if code != 0 or not counted or any("%Error" in line or "%Fatal" in line for line in lines):
        return "the run did not finish with counted errors"
    if int(counted.group(1)) != len(errors):
        return f"{counted.group(1)} errors, {len(errors)} printed"
    kind, tag, _ = entry
    for line in errors:
        match = TAGGED_ERROR.match(line)
        if not match or match.groups() != (kind, tag):
            return f"a failure other than {kind} {tag}"
    metrics = [line.split()[1] for line in lines if line.startswith("METRIC ") and len(line.split()) > 1]
    if kind == "metric" and tag not in metrics:
        return f"no METRIC line {tag}"
    return None


def file_list(build, flist_override=None, sva=True):
    flist = os.path.join(ROOT, "rtl", f"emb_{build}.f")
    if flist_override:
        flist = os.path.join(ROOT, flist_override.replace("{build}", build))
    args = []
    with open(flist) as f:
        for line in f:
            line = line.strip()
            if not line or line.startswith("//") or line.startswith("#"):
                continue
            args.append(line)
    if sva:
        args += sorted(os.path.relpath(p, ROOT) for p in glob.glob(os.path.join(ROOT, "dv/sva/*.sv")))
    return args


def build(build_name, jobs, flist_override=None, sva=True, folder=None, opt="-O1", reuse=None,
          monitor=True):
    obj = os.path.join(ROOT, "build", folder or build_name, "obj")
    os.makedirs(obj, exist_ok=True)
    cmd = [
        "verilator", "--main", "--exe", "--timing", "--assert", "--top-module", "emb_tb",
        "--x-assign", "unique", "--x-initial", "unique",
        "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-TIMESCALEMOD",
        "--output-split", "10000", "--output-split-cfuncs", "1000",
        # a fixed number of compile units, so that the build splits the same way on any core count
        "--output-groups", str(OUTPUT_GROUPS),
        "-j", str(jobs), "-Mdir", obj, "-o", "Vemb_tb",
        "-CFLAGS", f"-I{ROOT}/dv/model",
        "+incdir+dv/tb", "+incdir+dv/tests", "+incdir+dv/model",
    ]
    tb_files = [f for f in TB_FILES if monitor or f not in MONITOR_FILES]
    cmd += file_list(build_name, flist_override, sva) + tb_files + C_FILES
    log = os.path.join(ROOT, "build", folder or build_name, "build.log")
    start = time.time()
    with open(log, "w") as f:
        ok = subprocess.run(cmd, cwd=ROOT, stdout=f, stderr=subprocess.STDOUT).returncode == 0
        verilated = time.time()
        if ok:
            write_opt_makefile(obj, opt)
            if reuse:
                f.write(reuse_objects(obj, reuse) + "\n")
            make = ["make", "-C", obj, "-f", "Vemb_tb.mk", "-f", OPT_MAKEFILE, "-j", str(jobs), "Vemb_tb"]
            f.write(" ".join(make) + "\n")
            f.flush()
            ok = subprocess.run(make, cwd=ROOT, stdout=f, stderr=subprocess.STDOUT).returncode == 0
    print(f"build {folder or build_name}: {'ok' if ok else 'FAILED'} "
          f"(verilate {verilated - start:.0f} s, compile {time.time() - verilated:.0f} s, "
          f"log {os.path.relpath(log, ROOT)})", flush=True)
    return ok


def reuse_objects(obj, reference):
    # Make compares times, so a generated file equal to the reference's gets a time before
    # the reference objects, and those get a time before every file that differs. The times
    # are all set here, because a large build writes its files over more than a minute.
    ref = os.path.join(reference, os.path.relpath(obj, ROOT))
    binary = os.path.join(ref, "Vemb_tb")
    makefile = os.path.join(ref, "Vemb_tb.mk")
    if os.path.realpath(ref) == os.path.realpath(obj):
        return "reuse: the reference is this build"
    if not os.path.exists(binary) or os.path.getmtime(binary) < os.path.getmtime(makefile):
        return f"reuse: no finished build in {ref}"

    def rules(path, old):
        with open(path) as f:
            text = f.read()
        if old:
            text = text.replace(os.path.abspath(old), ROOT)
        return [line for line in text.splitlines() if not re.match(r"  (\.\./)+", line)]

    if rules(makefile, reference) != rules(os.path.join(obj, "Vemb_tb.mk"), None):
        return f"reuse: the makefile differs from {makefile}"

    now = time.time()
    same = differ = 0
    for name in sorted(os.listdir(obj)):
        path = os.path.join(obj, name)
        if not os.path.isfile(path):
            continue
        other = os.path.join(ref, name)
        if name == "Vemb_tb.mk" or (os.path.isfile(other) and filecmp.cmp(path, other, shallow=False)):
            os.utime(path, (now - 20, now - 20))
            same += 1
        else:
            os.utime(path, (now, now))
            differ += 1
    # An object is taken only when every file its dependency list names still exists. A fault
    # can change the number of generated files, and make stops on a missing prerequisite.
    objects = 0
    for name in sorted(os.listdir(ref)):
        if not name.endswith((".o", ".gch")):
            continue
        stem = name[:-2] if name.endswith(".o") else name[:-4]
        deps = os.path.join(ref, stem + ".d")
        if not os.path.isfile(deps):
            continue
        with open(deps) as f:
            text = f.read().replace("\\\n", " ")
        files = [d for line in text.splitlines() if ":" in line for d in line.split(":", 1)[1].split()]
        if not all(os.path.exists(d if os.path.isabs(d) else os.path.join(obj, d)) for d in files):
            continue
        for item in (name, stem + ".d"):
            shutil.copyfile(os.path.join(ref, item), os.path.join(obj, item))
            os.utime(os.path.join(obj, item), (now - 10, now - 10))
        objects += 1
    return f"reuse: {objects} objects from {ref}, {same} files equal, {differ} differ"


def write_opt_makefile(obj, opt):
    # The file that holds the initial block of emb_tb (the sequences of every test, one
    # coroutine of about 200,000 lines) is compiled without optimization, which cuts its
    # compile time from about eight minutes to one. The rest is compiled at the design's level.
    prefix = "Vemb_tb_emb_tb__0"
    targets = []
    for path in sorted(glob.glob(os.path.join(obj, "Vemb_tb*.cpp"))):
        name = os.path.basename(path)[:-4]
        if name == prefix:
            targets.append(name)
        elif name.startswith("Vemb_tb_vm_classes_"):
            with open(path) as f:
                if f'#include "{prefix}.cpp"' in f.read():
                    targets.append(name)
    # It takes the precompiled header of the slow-path code, which is built at -O0 too.
    lines = [f"OPT_FAST = {opt}", "OPT_SLOW = -O0", "OPT_GLOBAL = -O0"]
    for target in targets:
        lines += [f"{target}.o: Vemb_tb__pch.h.slow.gch",
                  f"{target}.o: private OPT_FAST = $(OPT_SLOW)",
                  f"{target}.o: private VK_PCH_I_FAST = $(VK_PCH_I_SLOW)"]
    with open(os.path.join(obj, OPT_MAKEFILE), "w") as f:
        f.write("\n".join(lines) + "\n")


def run_one(name, build_name, seed, extra, folder=None):
    binary = os.path.join(ROOT, "build", folder or build_name, "obj", "Vemb_tb")
    args = [binary, f"+test={name}", f"+seed={seed}", "+verilator+rand+reset+2",
            f"+verilator+seed+{seed}"] + extra
    if any(a.startswith("+test=") for a in extra):
        args = [a for a in args if a != f"+test={name}"]
    logdir = os.path.join(ROOT, "build", folder or build_name, "logs")
    os.makedirs(logdir, exist_ok=True)
    log = os.path.join(logdir, f"{name}_{seed}.log")
    start = time.time()
    try:
        result = subprocess.run(args, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                timeout=RUN_TIMEOUT)
        out = result.stdout.decode(errors="replace")
        code = result.returncode
    except subprocess.TimeoutExpired as e:
        out = (e.stdout or b"").decode(errors="replace") + "\nwall-clock time-out\n"
        code = -1
    with open(log, "w") as f:
        f.write(out)
    metrics = [line for line in out.splitlines() if line.startswith("METRIC ")]
    verdict = [line for line in out.splitlines() if line.startswith(("PASS ", "FAIL "))]
    failures = failure_lines(out, code)
    passed = code == 0 and len(verdict) == 1 and verdict[0].startswith("PASS ") and not failures
    return name, build_name, seed, passed, (out, code, failures), metrics, time.time() - start, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="both", choices=["large", "small", "both"])
    parser.add_argument("--list", default="dv/tests/tests.list")
    parser.add_argument("--known", default="dv/tests/known_issues.list")
    parser.add_argument("--only", default=None, help="run only these test names, comma separated")
    parser.add_argument("--strict", action="store_true",
                        help="a listed known issue that fails counts as a failure")
    parser.add_argument("--seed", type=int, default=None)
    parser.add_argument("--no-build", action="store_true")
    parser.add_argument("--no-sva", action="store_true", help="leave out the bound unit checkers")
    parser.add_argument("--no-monitor", action="store_true",
                        help="leave out the testbench monitors that read signals inside the design")
    parser.add_argument("--flist", default=None, help="file list instead of rtl/emb_<build>.f, {build} expands")
    parser.add_argument("--dir", default="{build}", help="build folder under build/, {build} expands")
    parser.add_argument("--opt", default="-O1", help="C++ optimization of the design's evaluation code")
    parser.add_argument("--reuse", default=None,
                        help="tree with a finished build of the same configuration whose objects are reused")
    parser.add_argument("--plusarg", action="append", default=[],
                        help="plusarg added to every run, such as +EMB_MUTANT=5 (may repeat)")
    parser.add_argument("-j", type=int, default=len(os.sched_getaffinity(0)))
    args = parser.parse_args()

    runs = [(name, build_name, seed, extra + args.plusarg)
            for name, build_name, seed, extra in read_list(os.path.join(ROOT, args.list))]
    known = {} if args.strict else read_known(os.path.join(ROOT, args.known))
    builds = ["large", "small"] if args.build == "both" else [args.build]
    runs = [r for r in runs if r[1] in builds]
    if args.only:
        names = set(args.only.split(","))
        missing = names - {r[0] for r in runs}
        if missing:
            sys.exit(f"not in {args.list} for this build: {', '.join(sorted(missing))}")
        runs = [r for r in runs if r[0] in names]
    if args.seed is not None:
        runs = [r for r in runs if r[2] == args.seed]

    def folder(build_name):
        return args.dir.replace("{build}", build_name)

    failed_builds = set()
    if not args.no_build:
        with concurrent.futures.ThreadPoolExecutor(len(builds)) as pool:
            per_build = max(1, args.j // len(builds))
            results = dict(zip(builds, pool.map(
                lambda b: build(b, per_build, args.flist, not args.no_sva, folder(b), args.opt, args.reuse,
                                not args.no_monitor),
                builds)))
        failed_builds = {b for b, ok in results.items() if not ok}

    def state_of(outcome):
        name, build_name, seed, ok, (out, code, failures), metrics, seconds, log = outcome
        entry = is_known(known, name, build_name, seed)
        if ok:
            return ("KNOWN-PASS" if entry else "PASS"), None
        if not entry:
            return "FAIL", None
        refused = excuse(out, code, entry)
        if refused:
            return "FAIL", f"listed for {entry[0]} {entry[1]}, not excused: {refused}"
        return "KNOWN", None

    outcomes = []
    for name, build_name, seed, extra in runs:
        if build_name in failed_builds:
            outcomes.append((name, build_name, seed, False, ("", 0, ["build failed"]), [], 0.0, ""))
    todo = [r for r in runs if r[1] not in failed_builds]
    with concurrent.futures.ThreadPoolExecutor(max(1, args.j)) as pool:
        futures = [pool.submit(run_one, *r, folder(r[1])) for r in todo]
        for future in concurrent.futures.as_completed(futures):
            outcome = future.result()
            outcomes.append(outcome)
            name, build_name, seed, ok, (out, code, failures), metrics, seconds, log = outcome
            for m in metrics:
                print(f"  {build_name:5} {m}")
            state, note = state_of(outcome)
            verdict = [line for line in failures if line.startswith("FAIL ")]
            print(f"{state} {name:18} {build_name:5} seed {seed:<4} {seconds:6.1f} s"
                  + ("" if ok else f"  {(verdict or failures)[0]}"), flush=True)
            for line in failures + ([note] if note else []):
                print(f"    {line}", flush=True)

    passed = failed = 0
    known_failures = []
    known_passes = []
    for outcome in outcomes:
        name, build_name, seed, ok, (out, code, failures), metrics, seconds, log = outcome
        state, note = state_of(outcome)
        entry = is_known(known, name, build_name, seed)
        if ok:
            passed += 1
            if entry:
                known_passes.append(f"{name} {build_name} {seed}")
        elif state == "KNOWN":
            known_failures.append(f"{name} {build_name} seed {seed}: {entry[0]} {entry[1]}, {entry[2]}")
        else:
            failed += 1
            if failures == ["build failed"]:
                print(f"FAIL {name:18} {build_name:5} seed {seed:<4} build failed")
    if known_failures:
        print(f"known issues ({len(known_failures)} failed as listed, not counted below):")
        for line in known_failures:
            print(f"  {line}")
    if known_passes:
        print(f"known issues that passed ({len(known_passes)}), to be taken off the list:")
        for line in known_passes:
            print(f"  KNOWN-PASS {line}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or failed_builds else 0


if __name__ == "__main__":
    sys.exit(main())
