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


# A top-level test stops at the clock edge after its first error and at a
# cycle watchdog of this many times its cycles on the unmutated copy, so a
# killed mutant ends early instead of running out its wall-clock limit.
WATCHDOG_FACTOR = 2
STOP_ARGS = "+stop_on_error"


def base_file(work, test):
    return work / f"base_{test}.result"


# every test runs on one unmutated copy, so the top-level harness is built once for all of them
def run_baseline(test, copy, work, timeout):
    log = work / f"base_{test}.log"
    log.write_text("")
    extra = [f"TEST_ARGS={STOP_ARGS}"] if top_level(test) else []
    passed = run_make(copy, f"test-{test}", log, timeout, *extra) == 0
    # the harness's last line: "<test> seed <n>: <cycles> cycles, ..."
    found = re.findall(r"seed \d+: (\d+) cycles", log.read_text())
    cycles = int(found[-1]) if passed and found and top_level(test) else 0
    base_file(work, test).write_text(f"{'pass' if passed else 'fail'} {cycles}\n")
    return test, passed


def read_baseline(work, test):
    path = base_file(work, test)
    if not path.exists():
        return None, 0
    state, cycles = path.read_text().split()
    return state == "pass", int(cycles)


def top_level(test):
    return test.startswith(("top_", "fault_", "param_"))


def harness_target(test):
    if test.startswith("fault_"):
        return "fault-build"
    if test.startswith("top_"):
        return "top-build"
    return None


def run_row(row, work, timeout, baseline=None):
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
    extra = []
    if top_level(row["test"]):
        # the harness builds before the baseline is known, so the two overlap
        harness = harness_target(row["test"])
        if harness and run_make(copy, harness, log, timeout) != 0:
            return row["id"], NOT_BUILT, note
        passed, cycles = baseline() if baseline else (None, 0)
        args = STOP_ARGS + (f" +max_cycles={WATCHDOG_FACTOR * cycles}" if cycles else "")
        extra = [f"TEST_ARGS={args}"]
    status = run_make(copy, f"test-{row['test']}", log, timeout, *extra)
    if status is None:
        return row["id"], NO_VERDICT, ", ".join(filter(None, [note, "wall-clock limit reached"]))
    return row["id"], KILLED if status != 0 else SURVIVED, note


def result_file(work, ident):
    return work / f"m{ident}.result"


def write_result(work, ident, verdict, note):
    result_file(work, ident).write_text(f"{verdict}\t{note}\n")


def read_result(work, ident):
    path = result_file(work, ident)
    if not path.exists():
        return NO_VERDICT, "the row was not run"
    verdict, _, note = path.read_text().rstrip("\n").partition("\t")
    return verdict, note


def one_row(row, proved, work, timeout, baseline):
    if row["id"] in proved:
        return prove_row(row, work, timeout)
    return run_row(row, work, timeout, baseline)


# Every verdict, the waivers and known issues applied, and the run's status.
def report(table, rows, results, skipped):
    waivers = listed(WAIVED)
    proved = listed(PROVED_LIST)
    issues = listed(ROOT / "dv" / "known_issues.txt", "mutant-")
    unknown = [i for i in list(proved) + list(waivers) if i not in {r["id"] for r in table}]
    for row in rows:
        verdict, note = results[row["id"]]
        print(f"mutant {row['id']}: {verdict}" + (f" ({note})" if note else ""), flush=True)
    results = {i: v for i, (v, _) in results.items()}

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


# a kill counts only where the test passes on the unmutated copy
def judged(row, verdict, note, clean):
    if verdict == KILLED and not clean:
        return NO_VERDICT, ", ".join(filter(None, [note, f"{row['test']} fails without the mutant"]))
    return verdict, note


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", action="append", default=[])
    parser.add_argument("--row", action="append", default=[], help="run only these row ids")
    parser.add_argument("--proofs-only", action="store_true", help="run only the rows listed in proved.txt")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--work", type=pathlib.Path, required=True)
    parser.add_argument("--timeout", type=int, default=900)
    # one step at a time, for a scheduler that packs them with other work
    parser.add_argument("--list", action="store_true", help="print the selected rows as 'id kind test'")
    parser.add_argument("--copy-base", action="store_true", help="make the unmutated copy")
    parser.add_argument("--base", help="run this test on the unmutated copy")
    parser.add_argument("--one", help="run this row, after its test's --base step")
    parser.add_argument("--summary", action="store_true", help="report the verdicts the --one steps left")
    args = parser.parse_args()
    with TABLE.open() as handle:
        table = list(csv.DictReader(handle))
    proved = listed(PROVED_LIST)
    rows = [r for r in table if r["unit"] in args.unit and (not args.row or r["id"] in args.row)]
    if args.proofs_only:
        rows = [r for r in rows if r["id"] in proved]
    skipped = [r["id"] for r in table if r not in rows]
    simulated = [r for r in rows if r["id"] not in proved]
    tests = sorted({r["test"] for r in simulated}, key=lambda t: (not top_level(t), t))
    args.work.mkdir(parents=True, exist_ok=True)

    if args.list:
        for r in rows:
            kind = "proof" if r["id"] in proved else ("top" if top_level(r["test"]) else "unit")
            print(r["id"], kind, r["test"])
        for t in tests:
            print(f"base_{t}", "base", t)
        return 0
    if args.copy_base:
        make_copy(args.work, "base")
        return 0
    if args.base:
        _, passed = run_baseline(args.base, args.work / "base", args.work, args.timeout)
        print(f"{args.base} on the unmutated copy: {'passes' if passed else 'fails'}")
        return 0
    if args.one:
        row = next((r for r in table if r["id"] == args.one), None)
        if row is None:
            print(f"no mutant {args.one} in table.csv")
            return 1
        ident, verdict, note = one_row(row, proved, args.work, args.timeout,
                                       lambda: read_baseline(args.work, row["test"]))
        write_result(args.work, ident, verdict, note)
        print(f"mutant {ident}: {verdict}" + (f" ({note})" if note else ""))
        return 0
    if not rows:
        print("no mutants selected")
        return 1
    if args.summary:
        results = {}
        for r in rows:
            verdict, note = read_result(args.work, r["id"])
            if r["id"] not in proved:
                clean, _ = read_baseline(args.work, r["test"])
                if clean is None:
                    verdict, note = NO_VERDICT, f"{r['test']} was not run on the unmutated copy"
                else:
                    verdict, note = judged(r, verdict, note, clean)
            results[r["id"]] = (verdict, note)
        return report(table, rows, results, skipped)

    # Rows listed as equivalent are proved instead of simulated. Each test also
    # runs on an unmutated copy, since a test that fails there kills nothing,
    # and a top-level row waits for that run's cycle count before its own test.
    # The proofs and the rows whose test needs the top-level harness start
    # first, because they take longest (each such row builds the harness on
    # its own copy).
    base = make_copy(args.work, "base") if tests else None
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        baselines = {t: pool.submit(run_baseline, t, base, args.work, args.timeout) for t in tests}

        def waiter(test):
            return lambda: (baselines[test].result(), read_baseline(args.work, test))[1]
        futures = {r["id"]: pool.submit(prove_row, r, args.work, args.timeout) for r in rows if r["id"] in proved}
        futures.update({r["id"]: pool.submit(run_row, r, args.work, args.timeout, waiter(r["test"]))
                        for r in simulated if top_level(r["test"])})
        for r in simulated:
            if r["id"] not in futures:
                futures[r["id"]] = pool.submit(run_row, r, args.work, args.timeout, waiter(r["test"]))
        clean = {t: f.result()[1] for t, f in baselines.items()}
        results = {}
        for row in rows:
            ident, verdict, note = futures[row["id"]].result()
            if row["id"] not in proved:
                verdict, note = judged(row, verdict, note, clean[row["test"]])
            results[ident] = (verdict, note)
    return report(table, rows, results, skipped)


if __name__ == "__main__":
    sys.exit(main())
