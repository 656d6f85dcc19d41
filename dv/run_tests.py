#!/usr/bin/env python3
import argparse
import pathlib
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent

# seconds an item of a kind is taken to need when no earlier run timed it
GUESS = {"test": 30, "build": 240, "lint": 30, "elab": 60, "proof": 60, "mutant": 120, "report": 30,
         "step": 30}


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


# Seconds per item, "seconds name" a line, from a file written by --times-out.
def read_times(paths):
    times = {}
    for path in paths:
        if path and path.exists():
            for line in path.read_text().splitlines():
                fields = line.split()
                if len(fields) == 2 and not line.startswith("#"):
                    times[fields[1]] = float(fields[0])
    return times


# seconds an item that needs more cores than are free may be passed over
HOLD = 60


class Item:
    def __init__(self, name, kind, weight, needs, target, listed=True):
        self.name, self.kind, self.weight, self.needs, self.target = name, kind, weight, needs, target
        self.listed = listed
        self.started = False
        self.waiting_since = None
        self.users = []
        self.rank = 0.0
        self.status = None
        self.seconds = 0.0

    @property
    def counted_as_test(self):
        return self.kind == "test"


# Items of an --items file: "name kind weight needs target", needs a comma
# list of item names or "-". A test named on the command line is the item
# "name test 1 - test-name".
def read_items(path, tests):
    items = []
    if path:
        for line in path.read_text().splitlines():
            fields = line.split()
            if not fields or line.startswith("#"):
                continue
            if len(fields) != 5:
                raise SystemExit(f"{path}: malformed item line: {line}")
            name, kind, weight, needs, target = fields
            items.append(Item(name, kind, int(weight), [] if needs == "-" else needs.split(","), target))
    items += [Item(t, "test", 1, [], f"test-{t}", listed=False) for t in tests]
    return items


def run_one(item, logs, timeout):
    log = logs / f"{item.name}.log"
    start = time.monotonic()
    with log.open("w") as out:
        try:
            # an item of an --items file is given as many jobs as it takes cores
            jobs = [f"JOBS={item.weight}"] if item.listed else []
            proc = subprocess.run(["make", "--no-print-directory", "-C", str(ROOT), *jobs, item.target],
                                  stdout=out, stderr=subprocess.STDOUT, timeout=timeout)
            status = proc.returncode
        except subprocess.TimeoutExpired:
            out.write(f"\nwall-clock limit of {timeout} s reached\n")
            status = -1
    return status, time.monotonic() - start


# Runs every item once its needs have ended, on at most `jobs` cores, an item
# of weight w taking w of them. Of the items that may start, the one with the
# longest chain of seconds through the items waiting on it goes first, so
# the run does not end on a long item that started late.
class Scheduler:
    def __init__(self, items, jobs, logs, timeout, times, issues):
        self.items = {i.name: i for i in items}
        if len(self.items) != len(items):
            raise SystemExit("an item is named twice")
        for item in items:
            for need in item.needs:
                if need not in self.items:
                    raise SystemExit(f"{item.name} needs {need}, which is not an item")
                self.items[need].users.append(item)
        self.jobs, self.logs, self.timeout, self.issues = jobs, logs, timeout, issues
        # an item never takes more cores than the run has
        for item in items:
            item.weight = max(1, min(item.weight, jobs))
        self.guess = {i.name: times.get(i.name, GUESS.get(i.kind, 30)) for i in items}
        self.lock = threading.Condition()
        self.free = jobs
        self.ranked()

    def ranked(self):
        done = {}

        def rank(item, trail=()):
            if item.name in done:
                return done[item.name]
            if item.name in trail:
                raise SystemExit(f"items wait on each other: {' '.join(trail)}")
            later = max((rank(u, trail + (item.name,)) for u in item.users), default=0.0)
            done[item.name] = self.guess[item.name] + later
            return done[item.name]

        for item in self.items.values():
            item.rank = rank(item)

    def ready(self, item):
        return item.status is None and all(self.items[n].status is not None for n in item.needs)

    # an item whose build failed does not run, and fails
    def blocked(self, item):
        return [n for n in item.needs if self.items[n].kind == "build" and self.items[n].status != 0]

    def report(self, item):
        secs = item.seconds
        if item.counted_as_test:
            if item.status == 0:
                word = "PASS" if item.name not in self.issues else "PASS (listed as known issue)"
            else:
                word = "FAIL (known issue)" if item.name in self.issues else "FAIL"
            print(f"{word:28s} {item.name} ({secs:.0f} s)", flush=True)
        else:
            word = "PASS" if item.status == 0 else "FAIL"
            print(f"{word:28s} {item.kind} {item.name} ({secs:.0f} s)", flush=True)

    def worker(self, item):
        try:
            status, secs = run_one(item, self.logs, self.timeout)
        except Exception as err:  # the item fails, and the run goes on
            (self.logs / f"{item.name}.log").write_text(f"not run: {err}\n")
            status, secs = -1, 0.0
        with self.lock:
            item.status, item.seconds = status, secs
            self.free += item.weight
            self.report(item)
            self.lock.notify_all()

    def run(self):
        threads = []
        with self.lock:
            while True:
                waiting = [i for i in self.items.values() if i.status is None and not i.started]
                if not waiting:
                    break
                for item in [i for i in waiting if self.ready(i) and self.blocked(i)]:
                    item.started, item.status = True, 1
                    (self.logs / f"{item.name}.log").write_text(
                        f"not run: {', '.join(self.blocked(item))} did not build\n")
                    self.report(item)
                ready = sorted((i for i in waiting if self.ready(i) and not i.started),
                               key=lambda i: -i.rank)
                started = False
                now = time.monotonic()
                for item in ready:
                    if item.weight > self.free:
                        # Lighter items fill the cores an item does not fit in, until it
                        # has waited a minute; then the cores are held for it as they free.
                        if item.waiting_since is None:
                            item.waiting_since = now
                        if now - item.waiting_since > HOLD:
                            break
                        continue
                    item.started = True
                    self.free -= item.weight
                    t = threading.Thread(target=self.worker, args=(item,))
                    t.start()
                    threads.append(t)
                    started = True
                if not started:
                    self.lock.wait(timeout=HOLD)
        for t in threads:
            t.join()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--logs", type=pathlib.Path, required=True)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--times", type=pathlib.Path, action="append", default=[],
                        help="seconds per item from an earlier run; a later file overrides an earlier one")
    parser.add_argument("--times-out", type=pathlib.Path, help="write this run's seconds per item here")
    parser.add_argument("--items", type=pathlib.Path, help="further items: name kind weight needs target")
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()
    args.logs.mkdir(parents=True, exist_ok=True)
    issues = known_issues()
    items = read_items(args.items, args.tests)
    if not any(i.counted_as_test for i in items):
        print("no tests registered")
        return 1
    start = time.monotonic()
    sched = Scheduler(items, args.jobs, args.logs, args.timeout, read_times(args.times), issues)
    sched.run()

    tests = [i for i in items if i.counted_as_test]
    steps = [i for i in items if not i.counted_as_test]
    # the reports' own output goes into the run's log in full
    for item in steps:
        if item.kind == "report":
            print(f"\n== {item.name}")
            print((args.logs / f"{item.name}.log").read_text().rstrip())
    print()
    passed = sum(1 for i in items if i.status == 0)
    failed = [i for i in items if i.status != 0]
    unexpected = [i for i in failed if not (i.counted_as_test and i.name in issues)]
    known = [i for i in failed if i.counted_as_test and i.name in issues]
    for item in known:
        print(f"known issue: {item.name}: {issues[item.name]}")
    for item in unexpected:
        print(f"see {args.logs / (item.name + '.log')}")
    print(f"tests: {sum(1 for i in tests if i.status == 0)} passed, "
          f"{sum(1 for i in tests if i.status != 0 and i.name not in issues)} failed")
    if steps:
        print(f"other steps (builds, lint, elaboration, proofs, mutants, coverage): "
              f"{sum(1 for i in steps if i.status == 0)} passed, {sum(1 for i in steps if i.status != 0)} failed")
        print(f"wall-clock time: {time.monotonic() - start:.0f} s on {args.jobs} cores")
    # a listed known issue that fails is reported above and does not count as failed below
    print(f"{len(known)} failed as listed known issues")
    print(f"{passed} passed, {len(unexpected)} failed")
    if args.times_out:
        kept = read_times([args.times_out])
        kept.update({i.name: i.seconds for i in items if i.seconds})
        args.times_out.write_text("".join(f"{kept[n]:.0f} {n}\n" for n in sorted(kept, key=lambda n: -kept[n])))
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
