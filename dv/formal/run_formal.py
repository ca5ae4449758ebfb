#!/usr/bin/env python3
"""Runs the SymbiYosys proofs listed in dv/formal/proofs.tsv and prints one line per proof."""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
HERE = os.path.join(ROOT, "dv", "formal")
TOOLS = ["yosys", "sby", "yosys-smtbmc", "yices-smt2", "bitwuzla", "boolector", "yosys-abc"]
MODES = {"kind": "k-induction", "pdr": "pdr", "bmc": "bmc"}  # a kind row may name its solver (kind:boolector)


def read_table(path):
    proofs = []
    with open(path) as table:
        for number, line in enumerate(table, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != 9:
                sys.exit(f"formal: {path}:{number}: expected 9 fields, found {len(fields)}")
            name, group, top, build, mode, depth, cover, sizes, files = fields
            mode, _, solver = mode.partition(":")
            if mode not in MODES:
                sys.exit(f"formal: {path}:{number}: unknown mode {mode}")
            proofs.append({
                "name": name,
                "set": group,
                "top": top,
                "build": build,
                "mode": mode,
                "solver": solver or "yices",
                "depth": int(depth),
                "cover": int(cover),
                "sizes": [] if sizes == "-" else sizes.split(","),
                "files": files.split(),
                "params": [],
            })
    return proofs


# A reduced size replaces a localparam value in a copy of the include files, or else sets a
# parameter of the wrapper.
def write_includes(proof, out):
    include = os.path.join(out, "include")
    os.makedirs(include)
    sources = {
        "emb_defs.vh": os.path.join(ROOT, "rtl", "include", "emb_defs.vh"),
        "emb_build.vh": os.path.join(ROOT, "rtl", "build", proof["build"], "emb_build.vh"),
    }
    texts = {name: open(path).read() for name, path in sources.items()}
    for size in proof["sizes"]:
        key, value = size.split("=")
        pattern = re.compile(r"^(localparam\s+" + re.escape(key) + r"\s*=)\s*[^;]*;", re.M)
        hits = [name for name in texts if pattern.search(texts[name])]
        if not hits:
            proof["params"].append(f"-G {key}={value}")
            continue
        texts[hits[0]] = pattern.sub(lambda m: f"{m.group(1)} {value};", texts[hits[0]])
    for name, text in texts.items():
        with open(os.path.join(include, name), "w") as handle:
            handle.write(text)
    return None


def count_properties(wrapper):
    text = re.sub(r"//.*", "", open(wrapper).read())
    return len(re.findall(r"\bassert\s*\(", text))


def write_sby(proof, out, timeout):
    files = [os.path.join(ROOT, f) for f in proof["files"]]
    tasks = ["proof"] + (["cover"] if proof["cover"] else [])
    if proof["mode"] == "bmc":
        options = [f"proof: mode bmc", f"proof: depth {proof['depth']}"]
        engine = "proof: abc bmc3"
    elif proof["mode"] == "kind":
        options = [f"proof: mode prove", f"proof: depth {proof['depth']}"]
        engine = f"proof: smtbmc {proof['solver']}"
    else:
        options = ["proof: mode prove"]
        engine = "proof: abc pdr"
    options.append(f"timeout {timeout}")
    if proof["cover"]:
        options += ["cover: mode cover", f"cover: depth {proof['cover']}"]
        engine += "\ncover: smtbmc yices"
    script = (f"read_slang -I {out}/include --top {proof['top']} " + " ".join(proof["params"] + files)
              + "\n"
              f"prep -top {proof['top']}\nsetundef -undriven -anyseq\nmemory_map\nopt -fast\n")
    # Out-of-range selects leave x bits after techmap, which the AIGER flows refuse, so the abc
    # engines get a gate-level netlist with every x made free.
    if proof["mode"] != "kind":
        script += "techmap\nopt -fast\n"
    script += "setundef -anyseq\n"
    with open(os.path.join(out, "formal.sby"), "w") as handle:
        handle.write("[tasks]\n" + "\n".join(tasks) + "\n\n")
        handle.write("[options]\n" + "\n".join(options) + "\n\n")
        handle.write("[engines]\n" + engine + "\n\n")
        handle.write("[script]\n" + script)
    return tasks


def run_proof(proof, work, timeout):
    out = os.path.join(work, proof["name"])
    shutil.rmtree(out, ignore_errors=True)
    os.makedirs(out)
    start = time.time()
    result = {"props": "?", "status": "ERROR", "note": ""}
    wrapper = os.path.join(ROOT, proof["files"][0])
    if not os.path.exists(wrapper):
        result["note"] = f"missing {proof['files'][0]}"
    else:
        result["props"] = count_properties(wrapper)
        error = write_includes(proof, out)
        if error:
            result["note"] = error
        else:
            tasks = write_sby(proof, out, timeout)
            try:
                with open(os.path.join(out, "sby.log"), "w") as log:
                    process = subprocess.Popen(["sby", "-f", "formal.sby"], cwd=out, stdout=log,
                                               stderr=subprocess.STDOUT, start_new_session=True)
                    try:
                        process.wait(timeout=timeout + 60)
                    except subprocess.TimeoutExpired:
                        os.killpg(process.pid, signal.SIGKILL)
                        process.wait()
                        raise
                status = {}
                for task in tasks:
                    path = os.path.join(out, f"formal_{task}", "status")
                    status[task] = open(path).read().split()[0] if os.path.exists(path) else "NONE"
                if all(value == "PASS" for value in status.values()):
                    result["status"] = "PASS"
                else:
                    result["status"] = "FAIL"
                    result["note"] = ", ".join(f"{task} {value}" for task, value in status.items())
            except subprocess.TimeoutExpired:
                result["status"] = "TIMEOUT"
                result["note"] = f"no result within {timeout} s"
    result["seconds"] = time.time() - start
    return result


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=os.path.join(HERE, "proofs.tsv"))
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "formal"))
    parser.add_argument("--set", default="ci", help="ci or release, the proofs of that set")
    parser.add_argument("--only", help="comma-separated proof names, of any set")
    parser.add_argument("-j", "--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    missing = [tool for tool in TOOLS if shutil.which(tool) is None]
    proofs = read_table(args.table)
    if args.only:
        names = args.only.split(",")
        unknown = set(names) - {p["name"] for p in proofs}
        if unknown:
            sys.exit(f"formal: no proof named {', '.join(sorted(unknown))}")
        proofs = [p for p in proofs if p["name"] in names]
    else:
        proofs = [p for p in proofs if p["set"] == args.set]
    if not proofs:
        sys.exit(f"formal: no proofs selected")
    if missing:
        print(f"formal: missing tool {', '.join(missing)}")
        print(f"formal: 0 passed, {len(proofs)} failed")
        return 1

    os.makedirs(args.work, exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_proof, p, args.work, args.timeout) for p in proofs]
        results = [f.result() for f in futures]

    passed = 0
    for proof, result in zip(proofs, results):
        depth = "-" if proof["mode"] == "pdr" else str(proof["depth"])
        sizes = ",".join(proof["sizes"]) or "full"
        line = (f"{proof['name']:<10} {result['props']:>3} props  {MODES[proof['mode']]:<11} "
                f"depth {depth:>2}  {sizes}  {result['status']}  {result['seconds']:.0f} s")
        if result["note"]:
            line += f"  ({result['note']}, see {os.path.relpath(args.work, ROOT)}/{proof['name']})"
        print(line)
        passed += result["status"] == "PASS"
    print(f"formal: {passed} passed, {len(proofs) - passed} failed")
    return 0 if passed == len(proofs) else 1


if __name__ == "__main__":
    sys.exit(main())
