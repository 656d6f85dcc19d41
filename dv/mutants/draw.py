#!/usr/bin/env python3
"""Draw RTL lines for mutation and pick one fault for each.

Lines are drawn once with shuf, half from control logic and half from
datapath logic, across the units given on the command line. Each drawn line
takes the first operator of OPERATORS that applies to it. With --since, only
lines added or changed after that revision are drawn. New rows are appended
to the table; existing rows are never changed.
"""
import argparse
import csv
import pathlib
import re
import subprocess

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = pathlib.Path(__file__).with_name("table.csv")
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# fixed operator list, tried in this order
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"\+ 1'b1", "+ 1'b0"),
    (r"(?<![+])\+(?![+:])", "-"),
    (r"(?<![-])-(?![-:>])", "+"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r"\^", "|"),
    (r"&(?!&)", "|"),
]

CONTROL_WORDS = re.compile(r"state|valid|ready|done|count|idx|ptr|busy|last|start|fault|abort|fire|claim|"
                           r"\bif\s*\(|\bcase\s*\(|_d\s*=\s*\w+_[a-z]+\b;")


def candidate_lines(path):
    rows = []
    in_comment = False
    assertion_depth = 0
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        stripped = text.strip()
        if in_comment:
            if "*/" in stripped:
                in_comment = False
            continue
        # assertions and covers are checks, not logic
        if assertion_depth > 0 or re.match(r"`CEL_(ASSERT|COVER)|assert |assume |cover ", stripped):
            assertion_depth += stripped.count("(") - stripped.count(")")
            if assertion_depth < 0:
                assertion_depth = 0
            continue
        # the reset branch and instance parameters are not drawn
        if re.search(r"rst_ni", stripped) or re.match(r"\.[A-Z_]+\s*\(", stripped):
            continue
        if stripped.startswith("/*"):
            in_comment = "*/" not in stripped
            continue
        if not stripped or stripped.startswith("//") or stripped.startswith("`"):
            continue
        if re.match(r"\w+\s*(\[[^\]]*\]\s*)*\w+(\s*\[[^\]]*\])*\s*;$", stripped):
            continue  # a declaration
        if re.match(r"(input|output|logic|localparam|parameter|typedef|import|module|endmodule|"
                    r"function|endfunction|begin|end|else|case|endcase|default|genvar|for)\b", stripped):
            continue
        if apply_operator(text) is None:
            continue
        rows.append((number, text))
    return rows


def changed_lines(path, since):
    """Line numbers of path that differ from revision since, from git's hunk headers."""
    command = ["git", "-C", str(ROOT), "diff", "--ignore-all-space", "--unified=0", since, "--",
               str(path.relative_to(ROOT))]
    out = subprocess.run(command, capture_output=True, text=True, check=True).stdout
    numbers = set()
    for start, count in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", out, re.MULTILINE):
        first, length = int(start), 1 if count == "" else int(count)
        numbers.update(range(first, first + length))
    return numbers


def apply_operator(text):
    code, _, comment = text.partition("//")
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            new = code[:match.start()] + replacement + code[match.end():]
            return new + ("//" + comment if comment else "")
    return None


def shuf(lines, count):
    if not lines or count <= 0:
        return []
    out = subprocess.run(["shuf", "-n", str(count)], input="\n".join(lines) + "\n",
                         capture_output=True, text=True, check=True).stdout
    return [line for line in out.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, required=True, help="rows to add")
    parser.add_argument("--unit", action="append", required=True,
                        help="UNIT=TEST: unit name and the test that should catch its mutants")
    parser.add_argument("--since", help="draw only lines added or changed after this revision")
    parser.add_argument("--kind", choices=["control", "datapath"],
                        help="draw lines of this kind only, to replace a row of that kind")
    args = parser.parse_args()
    tests = dict(item.split("=", 1) for item in args.unit)

    control, datapath = [], []
    for unit in tests:
        files = sorted((ROOT / "rtl").glob(f"{unit}.sv")) + sorted((ROOT / "rtl").glob(f"{unit}_*.sv"))
        for path in files:
            fresh = changed_lines(path, args.since) if args.since else None
            for number, text in candidate_lines(path):
                if fresh is not None and number not in fresh:
                    continue
                key = f"{unit}|{path.relative_to(ROOT)}|{number}"
                (control if CONTROL_WORDS.search(text) else datapath).append(key)

    rows = []
    if TABLE.exists():
        with TABLE.open() as handle:
            rows = list(csv.DictReader(handle))
    taken = {(r["file"], r["line"]) for r in rows}
    control = [k for k in control if tuple(k.split("|")[1:]) not in taken]
    datapath = [k for k in datapath if tuple(k.split("|")[1:]) not in taken]

    half = args.count // 2
    if args.kind == "control":
        half = 0
    elif args.kind == "datapath":
        half = args.count
    drawn = [(k, "control") for k in shuf(control, args.count - half)]
    drawn += [(k, "datapath") for k in shuf(datapath, half)]

    next_id = 1 + max((int(r["id"]) for r in rows), default=0)
    for key, kind in drawn:
        unit, file, line = key.split("|")
        text = (ROOT / file).read_text().splitlines()[int(line) - 1]
        rows.append({"id": str(next_id), "unit": unit, "file": file, "line": line, "kind": kind,
                     "old": text.strip(), "new": apply_operator(text).strip(), "test": tests[unit]})
        next_id += 1

    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(drawn)} rows added, {len(rows)} in the table")


if __name__ == "__main__":
    main()
