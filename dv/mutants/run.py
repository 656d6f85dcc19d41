#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test.

A mutant is killed when its test fails. A mutant whose copy does not pass
lint does not build and counts as neither. Only rows of the units named with
--unit run (the units whose own tests pass).
"""
import argparse
import concurrent.futures
import csv
import os
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = pathlib.Path(__file__).with_name("table.csv")
WAIVED = pathlib.Path(__file__).with_name("waived.txt")
COPY_DIRS = ["rtl", "dv", "sw", "tools", "formal", "syn"]


def waived():
    out = {}
    if WAIVED.exists():
        for line in WAIVED.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                ident, _, reason = line.partition(" ")
                out[ident] = reason
    return out


def known_issues():
    path = ROOT / "dv" / "known_issues.txt"
    out = set()
    if path.exists():
        for line in path.read_text().splitlines():
            if line.startswith("mutant-"):
                out.add(line.split()[0][len("mutant-"):])
    return out


def run_row(row, work, timeout):
    copy = work / f"m{row['id']}"
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for name in COPY_DIRS:
        shutil.copytree(ROOT / name, copy / name, ignore=shutil.ignore_patterns("build"))
    shutil.copy(ROOT / "Makefile", copy / "Makefile")
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # an edit above may have moved the line: take it if it is unique nearby
        near = [j for j in range(max(0, index - 40), min(len(lines), index + 41))
                if lines[j].strip() == row["old"]]
        if len(near) != 1:
            return row["id"], "line gone"
        index = near[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    env = dict(os.environ, CEL_ROOT=str(copy))
    log = work / f"m{row['id']}.log"
    with log.open("w") as out:
        lint = subprocess.run(["make", "-C", str(copy), "lint-unit", f"UNIT={row['unit']}"],
                              stdout=out, stderr=subprocess.STDOUT, env=env)
        if lint.returncode != 0:
            return row["id"], "does not build"
        try:
            test = subprocess.run(["make", "-C", str(copy), f"test-{row['test']}"],
                                  stdout=out, stderr=subprocess.STDOUT, env=env, timeout=timeout)
        except subprocess.TimeoutExpired:
            out.write("wall-clock limit reached\n")
            return row["id"], "no verdict (wall-clock limit)"
    return row["id"], "killed" if test.returncode != 0 else "survived"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", action="append", default=[])
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--work", type=pathlib.Path, required=True)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()
    with TABLE.open() as handle:
        rows = [r for r in csv.DictReader(handle) if r["unit"] in args.unit]
    if not rows:
        print("no mutants selected")
        return 1
    args.work.mkdir(parents=True, exist_ok=True)
    waivers = waived()
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for ident, verdict in pool.map(lambda r: run_row(r, args.work, args.timeout), rows):
            results[ident] = verdict
            print(f"mutant {ident}: {verdict}", flush=True)
    listed = known_issues()
    open_rows = [i for i, v in results.items()
                 if v in ("survived", "no verdict (wall-clock limit)") and i not in waivers]
    for ident in open_rows:
        if ident in listed:
            print(f"mutant {ident}: survivor listed as a known issue")
    bad = [i for i in open_rows if i not in listed]
    killed = sum(1 for v in results.values() if v == "killed")
    print(f"summary: {killed} killed, {len(open_rows)} survivors or undecided "
          f"({len(open_rows) - len(bad)} listed as known issues), "
          f"{sum(1 for i in results if i in waivers)} waived")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
