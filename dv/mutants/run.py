#!/usr/bin/env python3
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
SKIP = {".git", "build", "obj_dir", "__pycache__"}

# verdicts
KILLED = "killed"
SURVIVED = "survived"
NO_VERDICT = "no verdict"
NOT_BUILT = "does not build"
GONE = "line gone"


def listed(path, prefix=""):
    out = {}
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#") and line.startswith(prefix):
                ident, _, reason = line.partition(" ")
                out[ident[len(prefix):]] = reason.strip()
    return out


def make_copy(work, name):
    copy = work / name
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for entry in ROOT.iterdir():
        # the copies themselves may lie inside the tree
        if entry.name in SKIP or work.resolve().is_relative_to(entry.resolve()):
            continue
        if entry.is_dir():
            shutil.copytree(entry, copy / entry.name, ignore=shutil.ignore_patterns(*SKIP))
        else:
            shutil.copy(entry, copy / entry.name)
    return copy


# the index of the row's old text, and a note when it is not at the recorded line
def locate(row):
    path = ROOT / row["file"]
    if not path.is_file():
        return None, f"{row['file']} no longer exists"
    lines = path.read_text().splitlines()
    recorded = int(row["line"]) - 1
    if recorded < len(lines) and lines[recorded].strip() == row["old"]:
        return recorded, ""
    found = [j for j, text in enumerate(lines) if text.strip() == row["old"]]
    if len(found) == 1:
        return found[0], f"line {row['line']} moved to {found[0] + 1}"
    # several lines with its text and none at the recorded line: which one was drawn is unknown
    if found:
        return None, (f"line {row['line']} moved and {len(found)} lines have its text "
                      f"({', '.join(str(j + 1) for j in found)}), so the row needs its line set")
    return None, f"no line of {row['file']} reads as line {row['line']} did"


def run_make(copy, target, log, timeout, *extra):
    env = dict(os.environ, CEL_ROOT=str(copy))
    with log.open("a") as out:
        out.write(f"\n== make {target} {' '.join(extra)}\n")
        out.flush()
        try:
            # the copy builds in its own folder, whatever BUILD the caller gave
            return subprocess.run(["make", "--no-print-directory", "-C", str(copy), f"BUILD={copy / 'build'}",
                                   target, *extra],
                                  stdout=out, stderr=subprocess.STDOUT, env=env, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            out.write(f"wall-clock limit of {timeout} s reached\n")
            return None


def run_baseline(test, work, timeout):
    copy = make_copy(work, f"base_{test}")
    log = work / f"base_{test}.log"
    log.write_text("")
    return test, run_make(copy, f"test-{test}", log, timeout) == 0


def run_row(row, work, timeout):
    index, note = locate(row)
    if index is None:
        verdict = NO_VERDICT if "needs its line set" in note else GONE
        return row["id"], verdict, note
    copy = make_copy(work, f"m{row['id']}")
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    log = work / f"m{row['id']}.log"
    log.write_text("")
    if run_make(copy, "lint-unit", log, timeout, f"UNIT={row['unit']}") != 0:
        return row["id"], NOT_BUILT, note
    status = run_make(copy, f"test-{row['test']}", log, timeout)
    if status is None:
        return row["id"], NO_VERDICT, ", ".join(filter(None, [note, "wall-clock limit reached"]))
    return row["id"], KILLED if status != 0 else SURVIVED, note


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", action="append", default=[])
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--work", type=pathlib.Path, required=True)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()
    with TABLE.open() as handle:
        table = list(csv.DictReader(handle))
    rows = [r for r in table if r["unit"] in args.unit]
    skipped = [r["id"] for r in table if r["unit"] not in args.unit]
    if not rows:
        print("no mutants selected")
        return 1
    args.work.mkdir(parents=True, exist_ok=True)
    waivers = listed(WAIVED)
    issues = listed(ROOT / "dv" / "known_issues.txt", "mutant-")

    # each test also runs on an unmutated copy, since a test that fails there kills nothing
    tests = sorted({r["test"] for r in rows})
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        baselines = [pool.submit(run_baseline, t, args.work, args.timeout) for t in tests]
        mutants = [pool.submit(run_row, r, args.work, args.timeout) for r in rows]
        clean = dict(f.result() for f in baselines)
        results = {}
        for future, row in zip(mutants, rows):
            ident, verdict, note = future.result()
            if verdict == KILLED and not clean[row["test"]]:
                verdict, note = NO_VERDICT, ", ".join(filter(None, [note, f"{row['test']} fails without the mutant"]))
            results[ident] = verdict
            print(f"mutant {ident}: {verdict}" + (f" ({note})" if note else ""), flush=True)

    # a waiver covers a survivor only, never a mutant without a verdict
    open_rows = [i for i, v in results.items() if (v == SURVIVED and i not in waivers) or v == NO_VERDICT]
    to_remove = [i for i, v in results.items() if v in (GONE, NOT_BUILT)]
    for ident in open_rows:
        if ident in issues:
            print(f"mutant {ident}: {results[ident]}, listed as a known issue")
    for ident in to_remove:
        print(f"mutant {ident}: {results[ident]}, so its row must leave table.csv")
    if skipped:
        print(f"not run: mutants {' '.join(skipped)} (their units are not in the list given)")
    bad = [i for i in open_rows if i not in issues] + to_remove
    count = {v: sum(1 for x in results.values() if x == v) for v in (KILLED, SURVIVED, NO_VERDICT, NOT_BUILT, GONE)}
    print(f"mutants: {len(results)} run of {len(table)} rows, {count[KILLED]} killed, {count[SURVIVED]} survived, "
          f"{count[NO_VERDICT]} without a verdict, {count[NOT_BUILT]} do not build, {count[GONE]} lines gone; "
          f"{sum(1 for i, v in results.items() if v == SURVIVED and i in waivers)} survivors waived, "
          f"{sum(1 for i in open_rows if i in issues)} open and listed as known issues")
    if len(table) < 30:
        print(f"mutants: the table holds {len(table)} rows, short of the 30 the requirements ask for")
    if bad:
        print(f"mutants failing the run: {' '.join(bad)}")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
