#!/usr/bin/env python3

import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
GLUE = "emb_top"
MODULE_FORM = re.compile(r"^\s*module\s+(\w+)", re.M)
WORD_FORM = re.compile(r"\b(emb_\w+)\b")
COMMENT_FORM = re.compile(r"//[^\n]*|/\*.*?\*/", re.S)
CONFIG_FORM = re.compile(r"^EMB_(BUILD|UNIT) += (\S+)$", re.M)
BLACKBOX_FORM = re.compile(r"^export SYNTH_BLACKBOXES = (.*)$", re.M)
COMMIT_FORM = re.compile(r"[0-9a-f]{40}")
SOURCE_FORM = re.compile(r'\(\* src = "([^"]*)" \*\)')


def git(*args):
    result = subprocess.run(["git", *args], cwd=ROOT, capture_output=True, text=True)
    return result.returncode, result.stdout.strip()


def read_filelist(build):
    filelist = ROOT / "rtl" / f"emb_{build}.f"
    sources, includes = [], []
    for line in filelist.read_text().splitlines():
        line = line.strip()
        if line.startswith("+incdir+"):
            folder = ROOT / line[len("+incdir+"):]
            includes += sorted(path for path in folder.iterdir() if path.is_file())
        elif line and not line.startswith(("#", "+")):
            sources.append(ROOT / line)
    return sources, includes


def module_files(sources):
    files = {}
    for path in sources:
        for name in MODULE_FORM.findall(path.read_text()):
            if name in files:
                raise ValueError(f"module {name} in {files[name]} and {path}")
            files[name] = path
    return files


def unit_files(unit, files, includes, black_boxes=()):
    """Every file that can change the netlist of a unit. A file depends on each module whose name
    its code mentions, which covers every instance in the house style."""
    if unit not in files:
        raise ValueError(f"no module {unit} in the file list")
    found, pending = set(), [unit]
    while pending:
        name = pending.pop()
        if name in found:
            continue
        found.add(name)
        if name in black_boxes:
            continue
        code = COMMENT_FORM.sub("", files[name].read_text())
        for word in set(WORD_FORM.findall(code)):
            if word in files and word not in found:
                pending.append(word)
    return sorted({files[name] for name in found} | set(includes))


def check_run(run_dir, build, unit, rtl_commit, paths, black_boxes, errors):
    config = (run_dir / "config.mk").read_text()
    names = dict(CONFIG_FORM.findall(config))
    if names != {"BUILD": build, "UNIT": unit}:
        errors.append(f"{run_dir}/config.mk: run of {names}, expected {build}/{unit}")
    boxes = BLACKBOX_FORM.findall(config)
    if sorted(" ".join(boxes).split()) != sorted(black_boxes):
        errors.append(f"{run_dir}/config.mk: black boxes {boxes or 'none'}, "
                      f"expected {' '.join(black_boxes) or 'none'}")

    commit = (run_dir / "rtl_commit.txt").read_text().strip()
    if not COMMIT_FORM.fullmatch(commit):
        errors.append(f"{run_dir}/rtl_commit.txt: {commit!r} is not a committed RTL")
        return commit
    relative = [str(path.relative_to(ROOT)) for path in paths]
    status, changed = git("diff", "--name-only", commit, rtl_commit, "--", *relative)
    if status != 0:
        errors.append(f"{run_dir}: git diff against {commit} failed")
    elif changed:
        errors.append(f"{run_dir}: made on {commit[:7]}, and its files changed since: "
                      + ", ".join(changed.splitlines()))
    return commit


def prefix_netlist(source, target, prefix, rename):
    """Copy a Yosys netlist with every module it defines renamed to prefix + name, and the black
    boxes named in rename given their prefixed unit names."""
    names, sources = set(), set()
    with open(source) as text:
        for line in text:
            if line.startswith("module "):
                names.add(line[len("module "):].split("(")[0].strip())
            elif "(* src = " in line:
                for match in SOURCE_FORM.findall(line):
                    sources |= {place.rpartition(":")[0] for place in match.split("|")}
    renamed = {name: escape(prefix + unescape(name)) for name in names}
    renamed.update(rename)

    # A black box keeps its parameters, which OpenSTA cannot read and its netlist no longer needs.
    instances = {name: 0 for name in rename}
    parameters = None
    with open(source) as text, open(target, "w") as out:
        for line in text:
            if parameters is not None:
                if line.startswith("  ) "):
                    line = f"  {parameters} {line[len('  ) '):]}"
                    parameters = None
                else:
                    continue
            elif line.startswith("module "):
                name = line[len("module "):].split("(")[0].strip()
                line = f"module {renamed[name]}{line[len('module ') + len(name):]}"
            elif line.startswith("  ") and not line.startswith("   "):
                word = line[2:].split(" ", 1)[0]
                if word in renamed:
                    if word in instances:
                        instances[word] += 1
                    if line.rstrip().endswith("#("):
                        parameters = renamed[word]
                        continue
                    line = f"  {renamed[word]}{line[2 + len(word):]}"
            out.write(line)
    if parameters is not None:
        raise ValueError(f"{source}: parameters of a {parameters} instance do not end")
    return names, instances, sources


def unescape(name):
    return name[1:] if name.startswith("\\") else name


def escape(name):
    return name if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_$]*", name) else f"\\{name} "


def main():
    parser = argparse.ArgumentParser(description="Check and prefix the netlists of emb_top.")
    parser.add_argument("--build", required=True, choices=("large", "small"))
    parser.add_argument("--synth-dir", required=True, type=Path)
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    errors = []
    status, dirty = git("status", "--porcelain", "--", "rtl")
    if status != 0 or dirty:
        errors.append("rtl/ differs from its last commit, so the timed RTL has no commit")
    status, rtl_commit = git("log", "-1", "--format=%H", "--", "rtl")
    if status != 0 or not COMMIT_FORM.fullmatch(rtl_commit):
        errors.append("no commit of rtl/")

    sources, includes = read_filelist(args.build)
    files = module_files(sources)
    runs = [(unit, []) for unit in args.units] + [(GLUE, args.units)]
    netlists = []
    commits = []
    for unit, black_boxes in runs:
        run_dir = args.synth_dir / args.build / unit
        netlist = run_dir / "results" / "asap7" / unit / "base" / "1_2_yosys.v"
        missing = [path for path in (run_dir / "config.mk", run_dir / "rtl_commit.txt", netlist)
                   if not path.is_file()]
        if missing:
            errors.append(f"{run_dir}: no {', '.join(path.name for path in missing)}")
            continue
        try:
            paths = unit_files(unit, files, includes, black_boxes)
            commit = check_run(run_dir, args.build, unit, rtl_commit, paths, black_boxes, errors)
        except (ValueError, OSError) as error:
            errors.append(str(error))
            continue
        commits.append(f"{unit} {commit} {len(paths)}")
        netlists.append((unit, netlist, paths))

    if errors:
        for error in errors:
            print(f"FAIL {error}", file=sys.stderr)
        return 1

    # Prefixed copies
    rename = {unit: escape(f"{unit}__{unit}") for unit in args.units}
    order = []
    try:
        for unit, netlist, paths in netlists:
            order.append(copy_netlist(unit, netlist, args.out, rename, paths))
    except (ValueError, OSError) as error:
        print(f"FAIL {error}", file=sys.stderr)
        return 1

    (args.out / "netlists.txt").write_text("\n".join(order) + "\n")
    (args.out / "rtl_commits.txt").write_text(
        f"timed {rtl_commit}\n" + "".join(f"run {line}\n" for line in commits))
    return 0


def copy_netlist(unit, netlist, out_dir, rename, paths):
    target = out_dir / "netlists" / f"{unit}.v"
    if unit == GLUE:
        names, instances, sources = prefix_netlist(netlist, target, "", rename)
        unused = [name for name, count in instances.items() if count == 0]
        if names != {GLUE} or unused:
            raise ValueError(f"{netlist}: modules {sorted(names)}, no instance of "
                             f"{', '.join(unused) or 'none missing'}")
    else:
        names, _, sources = prefix_netlist(netlist, target, f"{unit}__", {})
        if unit not in names:
            raise ValueError(f"{netlist}: no module {unit}")

    # Every RTL source that the netlist names must be among the files checked.
    rtl = {name for name in sources if name.startswith("rtl/")}
    rtl |= {str(Path(name).relative_to(ROOT)) for name in sources
            if Path(name).is_absolute() and Path(name).is_relative_to(ROOT)}
    unchecked = rtl - {str(path.relative_to(ROOT)) for path in paths}
    if unchecked:
        raise ValueError(f"{netlist}: made from files outside the check: {', '.join(sorted(unchecked))}")
    return str(target)


if __name__ == "__main__":
    sys.exit(main())
