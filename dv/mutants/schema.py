#!/usr/bin/env python3
"""Writes a mutant schema: one copy of rtl/ that holds every selected row behind +EMB_MUTANT=N."""
import argparse
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
SELECT = "emb_mutant_sel"
DECLARATION = (f'  integer {SELECT}; initial if (!$value$plusargs("EMB_MUTANT=%d", {SELECT})) '
               f"{SELECT} = 0;")
WORD = re.compile(r"[A-Za-z0-9_'$]")
OPENERS = {"(": ")", "{": "}", "[": "]"}
CLOSERS = {")": "(", "}": "{", "]": "["}
NOT_ASSIGNABLE = ("localparam", "parameter", "genvar", "input", "output", "inout", "reg", "integer",
                  "real", "function", "task", "module", "defparam")
SIGNEDNESS = re.compile(r"\$signed|\$unsigned|\bsigned\b|>>>|<<<")


# ROWS
def read_rows(table, ids):
    rows = []
    with open(table) as f:
        for line in f:
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            fields = line.split("\t")
            if len(fields) < 8 or not re.fullmatch(r"M[0-9]+", fields[0]):
                continue
            if ids and fields[0] not in ids:
                continue
            rows.append({"id": fields[0], "file": fields[1], "line": int(fields[2]), "unit": fields[3],
                         "old": fields[5], "new": fields[6], "test": fields[7],
                         "number": int(fields[0][1:])})
    return rows


def locate(lines, row):
    # Same rule as the per-row copy: a moved line is found again by its unique exact text.
    index = row["line"] - 1
    if 0 <= index < len(lines) and lines[index] == row["old"]:
        return index
    matches = [k for k, text in enumerate(lines) if text == row["old"]]
    return matches[0] if len(matches) == 1 else None


# LINE SCANNING
def split_comment(line):
    k = 0
    quoted = False
    while k < len(line):
        c = line[k]
        if c == '"':
            quoted = not quoted
        elif not quoted and line.startswith("//", k):
            break
        elif not quoted and line.startswith("/*", k):
            break
        k += 1
    code = line[:k].rstrip()
    return code, line[len(code):]


def scan_groups(code):
    """Open position -> close position (None when the group closes on a later line), and the
    positions of closers whose opener is on an earlier line."""
    stack = []
    groups = {}
    stray = []
    quoted = False
    for k, c in enumerate(code):
        if c == '"':
            quoted = not quoted
        if quoted:
            continue
        if c in OPENERS:
            stack.append(k)
            groups[k] = None
        elif c in CLOSERS:
            if stack and code[stack[-1]] == CLOSERS[c]:
                groups[stack.pop()] = k
            else:
                stray.append(k)
    return groups, stray


def depth0(code, start, end, groups):
    """Positions in [start, end) that lie outside every group opened inside the range."""
    k = start
    while k < end:
        if k in groups:
            close = groups[k]
            if close is None or close >= end:
                return
            k = close + 1
            continue
        yield k
        k += 1


def assignment(code, start, end, groups, nonblocking=True):
    """Position and length of the first assignment operator at depth 0 in [start, end). Inside
    a group only a blocking one counts (a for header), and <= there is a comparison."""
    for k in depth0(code, start, end, groups):
        c = code[k]
        if c != "=":
            continue
        before = code[k - 1] if k > start else ""
        after = code[k + 1] if k + 1 < end else ""
        if after == "=" or before in "=!>" or (before == "<" and not nonblocking):
            continue
        if before == "<":
            # a comparison inside an expression has no left-hand side of its own here
            return k - 1, 2
        return k, 1
    return None


def diff_span(old, new):
    prefix = 0
    limit = min(len(old), len(new))
    while prefix < limit and old[prefix] == new[prefix]:
        prefix += 1
    suffix = 0
    while suffix < limit - prefix and old[-1 - suffix] == new[-1 - suffix]:
        suffix += 1
    start = prefix
    while start > 0 and WORD.match(old[start - 1]) and (
            start >= len(old) - suffix or WORD.match(old[start]) or WORD.match(new[start])):
        start -= 1
    end_old = len(old) - suffix
    while end_old < len(old) and WORD.match(old[end_old]) and end_old > 0 and (
            WORD.match(old[end_old - 1]) or end_old == start):
        end_old += 1
    end_new = end_old + len(new) - len(old)
    return start, end_old, end_new


# FORMS
def ternary(number, new, old):
    return f"(({SELECT} == {number}) ? ({new}) : ({old}))"


def trim(code, start, end):
    while start < end and code[start].isspace():
        start += 1
    while end > start and code[end - 1].isspace():
        end -= 1
    return start, end


def segment_of(code, open_pos, close_pos, start, end, groups):
    """The segment between depth-0 commas or semicolons of a group that holds [start, end),
    or None when it runs on past the line."""
    inner_end = close_pos if close_pos is not None else len(code)
    cuts = [k for k in depth0(code, open_pos + 1, inner_end, groups) if code[k] in ",;"]
    left = open_pos + 1
    right = inner_end
    for k in cuts:
        if k < start:
            left = k + 1
        elif k >= end:
            right = k
            break
        else:
            return None
    if right == len(code) and close_pos is None:
        return None
    return left, right


def previous_token(code, pos):
    k = pos - 1
    while k >= 0 and code[k].isspace():
        k -= 1
    if k < 0:
        return ""
    if WORD.match(code[k]):
        end = k + 1
        while k >= 0 and WORD.match(code[k]):
            k -= 1
        return code[k + 1:end]
    return code[k]


def next_char(code, pos):
    k = pos
    while k < len(code) and code[k].isspace():
        k += 1
    return code[k] if k < len(code) else ""


def candidates(code_old, code_new, groups_old, groups_new, stray, start, end_old, end_new):
    """Ranges X of the old code, innermost first, that can be swapped whole for a ternary."""
    delta = len(code_new) - len(code_old)
    found = []

    # a single operand token, such as a constant, read on the right of any assignment
    token_old = code_old[start:end_old]
    token_new = code_new[start:end_new]
    if (re.fullmatch(r"[A-Za-z0-9_'$]+", token_old) and re.fullmatch(r"[A-Za-z0-9_'$]+", token_new)
            and previous_token(code_old, start) not in (".", "#", "@")
            and next_char(code_old, end_old) not in ("(", "{")
            and assignment(code_old, end_old, len(code_old), groups_old) is None):
        found.append((start, end_old, "token"))

    enclosing = sorted((o for o, c in groups_old.items()
                        if o < start and (c is None or c >= end_old)), reverse=True)
    for open_pos in enclosing:
        close_old = groups_old[open_pos]
        close_new = groups_new.get(open_pos, "missing")
        if close_new == "missing" or (close_old is None) != (close_new is None):
            break
        if close_old is not None and close_new != close_old + delta:
            break
        kind = code_old[open_pos]
        before = previous_token(code_old, open_pos)
        if before in ("#", "@"):
            break
        if kind == "[":
            continue
        if kind == "(" and close_old is not None and next_char(code_old, close_old + 1) == "{":
            continue
        segment = segment_of(code_old, open_pos, close_old, start, end_old, groups_old)
        if segment is None:
            continue
        left, right = trim(code_old, *segment)
        inner = assignment(code_old, left, right, groups_old, nonblocking=False)
        if inner is not None:
            position, length = inner
            if position + length > start:
                continue
            left, right = trim(code_old, position + length, right)
        text = code_old[left:right]
        if kind == "{" and "," not in text and text.endswith("}") and not text.startswith("{"):
            # a replication: the span is in its count, which must stay constant, so the whole
            # replication is swapped where it is an operand closed on this line
            if close_old is not None:
                found.append((open_pos, close_old + 1, "replication"))
            continue
        if left <= start and right >= end_old:
            found.append((left, right, "group"))

    # right-hand side of an assignment that ends on this line
    if code_old.endswith(";") and code_new.endswith(";") and not stray:
        words = code_old.split()
        if words and words[0] not in NOT_ASSIGNABLE:
            found_assign = assignment(code_old, 0, len(code_old) - 1, groups_old)
            if found_assign is not None:
                position, length = found_assign
                if position + length <= start:
                    left, right = trim(code_old, position + length, len(code_old) - 1)
                    if left <= start and right >= end_old:
                        found.append((left, right, "rhs"))
    return found


def procedural(code):
    words = code.split()
    if not words or words[0] in NOT_ASSIGNABLE + ("assign", "wire", "end", "else", "begin", "case",
                                                  "endcase", "always", "initial", "generate"):
        return False
    return code.endswith(";")


def forms(row, lines, index):
    code_old, tail_old = split_comment(row["old"])
    code_new, tail_new = split_comment(row["new"])
    if tail_old != tail_new:
        return [], "the fault changes the comment"
    if SIGNEDNESS.search(code_old) or SIGNEDNESS.search(code_new):
        old_marks = SIGNEDNESS.findall(code_old)
        if old_marks != SIGNEDNESS.findall(code_new):
            return [], "old and new differ in signedness"
    groups_old, stray = scan_groups(code_old)
    groups_new, stray_new = scan_groups(code_new)
    start, end_old, end_new = diff_span(code_old, code_new)
    delta = len(code_new) - len(code_old)
    result = []
    for left, right, kind in candidates(code_old, code_new, groups_old, groups_new, stray + stray_new,
                                        start, end_old, end_new):
        text = (code_old[:left] + ternary(row["number"], code_new[left:right + delta],
                                          code_old[left:right]) + code_old[right:] + tail_old)
        result.append((kind, text))

    following = ""
    for later in lines[index + 1:]:
        later_code, _ = split_comment(later)
        if later_code.strip():
            following = later_code.strip()
            break
    if procedural(code_old.strip()) and procedural(code_new.strip()) and not re.match(r"else\b", following):
        indent = code_old[:len(code_old) - len(code_old.lstrip())]
        if code_new.startswith(indent):
            text = (f"{indent}if ({SELECT} == {row['number']}) begin {code_new.strip()} end "
                    f"else begin {code_old.strip()} end{tail_old}")
            result.append(("statement", text))
    return result, "" if result else "no form keeps the fault on one line"


# SELF-CHECK
def reduce(line, selected):
    """The line as it reads with the select fixed at the given value."""
    marker = re.compile(r"\(\(" + SELECT + r" == ([0-9]+)\) \? \(")
    while True:
        found = marker.search(line)
        if not found:
            break
        number = int(found.group(1))
        arms = []
        k = found.end() - 1
        for _ in range(2):
            while line[k] != "(":
                k += 1
            depth = 0
            begin = k
            while True:
                if line[k] == "(":
                    depth += 1
                elif line[k] == ")":
                    depth -= 1
                    if depth == 0:
                        break
                k += 1
            arms.append(line[begin + 1:k])
            k += 1
        assert line[k] == ")", line
        line = line[:found.start()] + (arms[0] if number == selected else arms[1]) + line[k + 1:]
    found = re.match(r"(\s*)if \(" + SELECT + r" == ([0-9]+)\) begin (.*) end else begin (.*) end(\s*(//.*|/\*.*)?)$",
                     line)
    if found:
        chosen = found.group(3) if int(found.group(2)) == selected else found.group(4)
        line = found.group(1) + chosen + found.group(5)
    return line


# TREE
def module_header_end(lines, index):
    """Index of the line that closes the header of the module enclosing lines[index]."""
    start = None
    for k in range(index, -1, -1):
        code, _ = split_comment(lines[k])
        if re.match(r"\s*endmodule\b", code) and k != index:
            return None
        if re.match(r"\s*module\s+[A-Za-z_]", code):
            start = k
            break
    if start is None:
        return None
    depth = 0
    for k in range(start, index):
        code, _ = split_comment(lines[k])
        for c in code:
            if c == "(":
                depth += 1
            elif c == ")":
                depth -= 1
            elif c == ";" and depth == 0:
                return k
    return None


def write_tree(rows, state, rtl, out):
    target = os.path.join(out, "rtl")
    if os.path.exists(target):
        shutil.rmtree(target)
    shutil.copytree(rtl, target)
    placed = {}
    by_file = {}
    for row in rows:
        if state[row["id"]]["mode"] == "schema":
            by_file.setdefault(row["file"], []).append(row)
    for name, file_rows in by_file.items():
        with open(os.path.join(rtl, os.path.relpath(name, "rtl"))) as f:
            lines = f.read().split("\n")
        headers = set()
        for row in file_rows:
            entry = state[row["id"]]
            lines[entry["index"]] = entry["forms"][entry["level"]][1]
            headers.add(entry["header"])
        # declarations go in bottom-up, and each shifts the lines after it by one
        for header in sorted(headers, reverse=True):
            lines.insert(header + 1, DECLARATION)
        for row in file_rows:
            entry = state[row["id"]]
            placed[(name, entry["index"] + 1 + sum(1 for h in headers if h < entry["index"]))] = row["id"]
        with open(os.path.join(out, name), "w") as f:
            f.write("\n".join(lines))
    return placed


def slang_errors(out, placed):
    """Rows whose schema line slang rejects, and errors on no row's line."""
    macro_models = []
    models = os.path.join(ROOT, "dv/macros/models.f")
    if os.path.exists(models):
        with open(models) as f:
            macro_models = [os.path.join(ROOT, line.strip()) for line in f if line.strip()]
    runs = [["-f", "rtl/emb_large.f"], ["-f", "rtl/emb_small.f"],
            ["-D", "EMB_MACROS", "-f", "rtl/emb_large.f"] + macro_models]
    rejected = set()
    other = []
    for args in runs:
        command = ["slang", "--quiet", "--top", "emb_top"] + args
        result = subprocess.run(command, cwd=out, stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
        text = result.stdout.decode(errors="replace")
        errors = [m for m in re.finditer(r"^(\S+?):([0-9]+):[0-9]+: error: (.*)$", text, re.M)]
        for error in errors:
            key = (os.path.normpath(error.group(1)), int(error.group(2)))
            if key in placed:
                rejected.add(placed[key])
            else:
                other.append(error.group(0))
        if result.returncode != 0 and not errors:
            other.append(f"slang {' '.join(args)} failed with no error line: {text.strip()[:400]}")
    return rejected, other


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=os.path.join(ROOT, "dv/mutants/mutants.tsv"))
    parser.add_argument("--rtl", default=os.path.join(ROOT, "rtl"))
    parser.add_argument("--out", required=True, help="folder that receives rtl/ and schema.tsv")
    parser.add_argument("--no-slang", action="store_true", help="leave out the slang check")
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    rows = read_rows(args.table, set(args.ids))
    if args.ids:
        missing = set(args.ids) - {row["id"] for row in rows}
        if missing:
            sys.exit(f"schema: not in {args.table}: {' '.join(sorted(missing))}")

    state = {}
    files = {}
    taken = set()
    for row in rows:
        entry = {"mode": "single", "reason": "", "forms": [], "level": 0, "index": None, "header": None}
        state[row["id"]] = entry
        path = os.path.join(args.rtl, os.path.relpath(row["file"], "rtl"))
        if not os.path.exists(path):
            entry.update(mode="stale", reason="the file is gone")
            continue
        if row["file"] not in files:
            with open(path) as f:
                files[row["file"]] = f.read().split("\n")
        lines = files[row["file"]]
        index = locate(lines, row)
        if index is None:
            entry.update(mode="stale", reason="the line no longer holds the drawn text")
            continue
        entry["index"] = index
        if (row["file"], index) in taken:
            entry["reason"] = "another row holds the same line"
            continue
        header = module_header_end(lines, index)
        if header is None:
            entry["reason"] = "no enclosing module header found"
            continue
        found, reason = forms(row, lines, index)
        # every form must read exactly as the row with the select fixed either way
        checked = []
        for kind, text in found:
            if reduce(text, row["number"]) == row["new"] and reduce(text, 0) == row["old"]:
                checked.append((kind, text))
            else:
                print(f"schema: {row['id']} {kind} form does not reduce to the row: {text}")
        if not checked:
            entry["reason"] = reason or "no form reduces to old and new"
            continue
        entry.update(mode="schema", forms=checked, header=header)
        taken.add((row["file"], index))

    # A form that slang rejects, such as a select in a constant expression, gives way to the
    # next wider one, and a row with none left is built on its own.
    for attempt in range(8):
        placed = write_tree(rows, state, args.rtl, args.out)
        if args.no_slang:
            break
        rejected, other = slang_errors(args.out, placed)
        if other:
            for line in other:
                print(f"schema: slang: {line}")
            sys.exit("schema: slang rejects the schema tree on no row's line")
        if not rejected:
            break
        for name in sorted(rejected):
            entry = state[name]
            entry["level"] += 1
            if entry["level"] >= len(entry["forms"]):
                entry.update(mode="single", reason="slang rejects every form")
    else:
        sys.exit("schema: slang still rejects the tree after eight rounds")

    with open(os.path.join(args.out, "schema.tsv"), "w") as f:
        f.write("# id\tmode\tform\tline\treason\n")
        for row in rows:
            entry = state[row["id"]]
            form = entry["forms"][entry["level"]][0] if entry["mode"] == "schema" else "-"
            line = entry["index"] + 1 if entry["index"] is not None else row["line"]
            f.write(f"{row['id']}\t{entry['mode']}\t{form}\t{line}\t{entry['reason'] or '-'}\n")
    counts = {}
    for entry in state.values():
        counts[entry["mode"]] = counts.get(entry["mode"], 0) + 1
    print("schema: " + ", ".join(f"{counts.get(mode, 0)} {mode}" for mode in ("schema", "single", "stale")))
    for row in rows:
        entry = state[row["id"]]
        if entry["mode"] != "schema":
            print(f"schema: {row['id']} {entry['mode']}: {entry['reason']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
