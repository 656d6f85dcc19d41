#!/usr/bin/env python3
import argparse
import concurrent.futures
import pathlib
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent


def known_issues():
    path = ROOT / "dv" / "known_issues.txt"
    issues = {}
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                issues[name] = reason.strip()
    return issues


# Seconds per test, "seconds name" a line, from a file written by --times-out.
def read_times(paths):
    times = {}
    for path in paths:
        if path and path.exists():
            for line in path.read_text().splitlines():
                fields = line.split()
                if len(fields) == 2 and not line.startswith("#"):
                    times[fields[1]] = float(fields[0])
    return times


def run_one(name, logs, timeout):
    log = logs / f"{name}.log"
    start = time.monotonic()
    with log.open("w") as out:
        try:
            proc = subprocess.run(["make", "--no-print-directory", "-C", str(ROOT), f"test-{name}"],
                                  stdout=out, stderr=subprocess.STDOUT, timeout=timeout)
            status = proc.returncode
        except subprocess.TimeoutExpired:
            out.write(f"\nwall-clock limit of {timeout} s reached\n")
            status = -1
    return name, status, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--logs", type=pathlib.Path, required=True)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--times", type=pathlib.Path, action="append", default=[],
                        help="seconds per test from an earlier run; a later file overrides an earlier one")
    parser.add_argument("--times-out", type=pathlib.Path, help="write this run's seconds per test here")
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()
    args.logs.mkdir(parents=True, exist_ok=True)
    issues = known_issues()
    if not args.tests:
        print("no tests registered")
        return 1
    # The longest tests start first, so the run does not end on one of them
    # alone. A test without a time is new and starts ahead of them.
    times = read_times(args.times)
    order = sorted(args.tests, key=lambda t: -times.get(t, float("inf")))
    results, seconds = [], {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, t, args.logs, args.timeout) for t in order]
        for fut in concurrent.futures.as_completed(futures):
            name, status, secs = fut.result()
            seconds[name] = secs
            if status == 0:
                word = "PASS" if name not in issues else "PASS (listed as known issue)"
            else:
                word = "FAIL (known issue)" if name in issues else "FAIL"
            print(f"{word:28s} {name} ({secs:.0f} s)", flush=True)
            results.append((name, status))
    passed = sum(1 for _, s in results if s == 0)
    failed = [n for n, s in results if s != 0]
    unexpected = [n for n in failed if n not in issues]
    known = [n for n in failed if n in issues]
    for name in known:
        print(f"known issue: {name}: {issues[name]}")
    for name in unexpected:
        print(f"see {args.logs / (name + '.log')}")
    # a listed known issue that fails is reported above and does not count as failed below
    print(f"{len(known)} failed as listed known issues")
    print(f"{passed} passed, {len(unexpected)} failed")
    if args.times_out:
        kept = read_times([args.times_out])
        kept.update(seconds)
        args.times_out.write_text("".join(f"{kept[n]:.0f} {n}\n" for n in sorted(kept, key=lambda n: -kept[n])))
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
