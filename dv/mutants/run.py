#!/usr/bin/env python3
import argparse
import concurrent.futures
import csv
import os
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = pathlib.Path(__file__).with_name("table.csv")
WAIVED = pathlib.Path(__file__).with_name("waived.txt")
PROVED_LIST = pathlib.Path(__file__).with_name("proved.txt")
SKIP = {".git", "build", "obj_dir", "__pycache__"}

# verdicts
KILLED = "killed"
SURVIVED = "survived"
NO_VERDICT = "no verdict"
NOT_BUILT = "does not build"
GONE = "line gone"
PROVED = "proved equivalent"
NOT_PROVED = "not proved"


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


# An equivalent row is proved by eqy on the module of its file, against the
# same module with the mutated line, each read with the rest of its unit.
def prove_row(row, work, timeout):
    index, note = locate(row)
    if index is None:
        return row["id"], GONE, note
    folder = work / f"p{row['id']}"
    if folder.exists():
        shutil.rmtree(folder)
    (folder / "gate").mkdir(parents=True)
    source = ROOT / row["file"]
    lines = source.read_text().splitlines(keepends=True)
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    mutant = folder / "gate" / source.name
    mutant.write_text("".join(lines))
    modules = re.findall(r"^\s*module\s+(\w+)", source.read_text(), re.MULTILINE)
    if len(modules) != 1:
        return row["id"], NOT_PROVED, f"{row['file']} holds {len(modules)} modules"
    top = modules[0]
    unit_list = (ROOT / "rtl" / f"{row['unit']}.f").read_text()
    original = "${CEL_ROOT}/" + row["file"]
    if original not in unit_list.split():
        return row["id"], NOT_PROVED, f"{row['file']} is not in rtl/{row['unit']}.f"
    (folder / "gate.f").write_text(unit_list.replace(original, str(mutant)))
    # An out-of-range select reads as undefined bits, as the simulators read it,
    # so the front end is told not to stop there. The bits of each matched
    # signal share one partition, which cuts the solver runs about tenfold.
    config = folder / "mutant.eqy"
    config.write_text(
        "[gold]\n"
        f"read_slang -DSYNTHESIS -Wno-range-oob -f {ROOT / 'rtl' / (row['unit'] + '.f')} --top {top}\n"
        f"prep -top {top}\n\n"
        "[gate]\n"
        f"read_slang -DSYNTHESIS -Wno-range-oob -f {folder / 'gate.f'} --top {top}\n"
        f"prep -top {top}\n\n"
        "[collect *]\n"
        "join *\n\n"
        "[strategy sat]\n"
        "use sat\n"
        "depth 5\n")
    log = work / f"p{row['id']}.log"
    env = dict(os.environ, CEL_ROOT=str(ROOT))
    with log.open("w") as out:
        try:
            status = subprocess.run(["eqy", "-f", "-j", "1", "-d", str(folder / "run"), str(config)],
                                    stdout=out, stderr=subprocess.STDOUT, env=env, timeout=timeout,
                                    cwd=folder).returncode
        except subprocess.TimeoutExpired:
            out.write(f"wall-clock limit of {timeout} s reached\n")
            return row["id"], NOT_PROVED, "wall-clock limit reached"
    # only a zero exit with eqy's own statement of success is a proof
    if status == 0 and "Successfully proved designs equivalent" in log.read_text():
        return row["id"], PROVED, note
    return row["id"], NOT_PROVED, ", ".join(filter(None, [note, f"eqy did not prove it, see {log.name}"]))


def run_make(copy, target, log, timeout, *extra):
    env = dict(os.environ, CEL_ROOT=str(copy))
    with log.open("a") as out:
        out.write(f"\n== make {target} {' '.join(extra)}\n")
        out.flush()
        try:
            # The copy builds in its own folder, whatever BUILD the caller gave,
            # and runs each test in the fast harness, since it needs no coverage data.
            return subprocess.run(["make", "--no-print-directory", "-C", str(copy), f"BUILD={copy / 'build'}",
                                   "TEST_BUILD=fast", target, *extra],
                                  stdout=out, stderr=subprocess.STDOUT, env=env, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            out.write(f"wall-clock limit of {timeout} s reached\n")
            return None


# every test runs on one unmutated copy, so the top-level harness is built once for all of them
def run_baseline(test, copy, work, timeout):
    log = work / f"base_{test}.log"
    log.write_text("")
    return test, run_make(copy, f"test-{test}", log, timeout) == 0


def top_level(test):
    return test.startswith(("top_", "fault_", "param_"))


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
    parser.add_argument("--row", action="append", default=[], help="run only these row ids")
    parser.add_argument("--proofs-only", action="store_true", help="run only the rows listed in proved.txt")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--work", type=pathlib.Path, required=True)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()
    with TABLE.open() as handle:
        table = list(csv.DictReader(handle))
    proved = listed(PROVED_LIST)
    rows = [r for r in table if r["unit"] in args.unit and (not args.row or r["id"] in args.row)]
    if args.proofs_only:
        rows = [r for r in rows if r["id"] in proved]
    skipped = [r["id"] for r in table if r not in rows]
    if not rows:
        print("no mutants selected")
        return 1
    args.work.mkdir(parents=True, exist_ok=True)
    waivers = listed(WAIVED)
    issues = listed(ROOT / "dv" / "known_issues.txt", "mutant-")
    unknown = [i for i in list(proved) + list(waivers) if i not in {r["id"] for r in table}]

    # Rows listed as equivalent are proved instead of simulated. Each test also
    # runs on an unmutated copy, since a test that fails there kills nothing.
    # The proofs and the rows whose test needs the top-level harness start
    # first, because they take longest (each such row builds the harness on
    # its own copy).
    simulated = [r for r in rows if r["id"] not in proved]
    tests = sorted({r["test"] for r in simulated}, key=lambda t: (not top_level(t), t))
    base = make_copy(args.work, "base") if tests else None
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {r["id"]: pool.submit(prove_row, r, args.work, args.timeout) for r in rows if r["id"] in proved}
        futures.update({r["id"]: pool.submit(run_row, r, args.work, args.timeout)
                        for r in simulated if top_level(r["test"])})
        baselines = [pool.submit(run_baseline, t, base, args.work, args.timeout) for t in tests]
        for r in simulated:
            if r["id"] not in futures:
                futures[r["id"]] = pool.submit(run_row, r, args.work, args.timeout)
        clean = dict(f.result() for f in baselines)
        results = {}
        for row in rows:
            ident, verdict, note = futures[row["id"]].result()
            if verdict == KILLED and not clean[row["test"]]:
                verdict, note = NO_VERDICT, ", ".join(filter(None, [note, f"{row['test']} fails without the mutant"]))
            results[ident] = verdict
            print(f"mutant {ident}: {verdict}" + (f" ({note})" if note else ""), flush=True)

    # a waiver or a known issue covers a survivor only, never a mutant without a verdict
    open_rows = [i for i, v in results.items() if v == SURVIVED and i not in waivers]
    undecided = [i for i, v in results.items() if v in (NO_VERDICT, NOT_PROVED)]
    to_remove = [i for i, v in results.items() if v in (GONE, NOT_BUILT)]
    for ident in open_rows:
        if ident in issues:
            print(f"mutant {ident}: {results[ident]}, listed as a known issue")
    for ident in to_remove:
        print(f"mutant {ident}: {results[ident]}, so its row must leave table.csv")
    for ident in undecided:
        if results[ident] == NOT_PROVED:
            print(f"mutant {ident}: listed in proved.txt but not proved: {proved[ident]}")
    if skipped:
        print(f"not run: mutants {' '.join(skipped)}")
    bad = [i for i in open_rows if i not in issues] + undecided + to_remove
    count = {v: sum(1 for x in results.values() if x == v)
             for v in (KILLED, SURVIVED, PROVED, NOT_PROVED, NO_VERDICT, NOT_BUILT, GONE)}
    print(f"mutants: {len(results)} run of {len(table)} rows, {count[KILLED]} killed, {count[SURVIVED]} survived, "
          f"{count[PROVED]} proved equivalent, {count[NOT_PROVED]} not proved, "
          f"{count[NO_VERDICT]} without a verdict, {count[NOT_BUILT]} do not build, {count[GONE]} lines gone; "
          f"{sum(1 for i, v in results.items() if v == SURVIVED and i in waivers)} survivors waived, "
          f"{sum(1 for i in open_rows if i in issues)} survivors listed as known issues")
    if len(table) < 30:
        print(f"mutants: the table holds {len(table)} rows, short of the 30 the requirements ask for")
    if len(waivers) > 2:
        print(f"mutants: waived.txt holds {len(waivers)} rows, more than the two allowed")
        bad.append("waivers")
    if unknown:
        print(f"mutants: proved.txt or waived.txt names rows not in table.csv: {' '.join(unknown)}")
        bad += unknown
    if bad:
        print(f"mutants failing the run: {' '.join(bad)}")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
