#!/usr/bin/env python3
import argparse
import concurrent.futures
import pathlib
import re
import shlex
import subprocess
import sys

# PATHS = 2 against PATHS = 1 of the same revision: (figure, at most this share of the one-path cycles)
RATIO_TARGETS = [("first_loop", 0.60), ("second_loop", 0.75), ("verify", 0.75)]
BUSY_TARGET = 0.85  # core 0 busy in each of Sign's round loops, two-path build
LOOPS = ("first_loop", "second_loop")
NEEDED = ("first_loop", "second_loop", "sign", "verify")
# what each build must report of itself: PATHS, and LANES where it is fixed
BUILDS = {"one": ("1", None), "two": ("2", None), "two-wide": ("2", "16")}
FIGURE_RE = re.compile(r"^PATHS_FIGURE (.*)$", re.M)


class Missing(Exception):
    pass


def test_name(set_name):
    return "top_paths_perf_" + set_name.replace("-", "_")


def run(build, command, set_name, logs):
    log = logs / f"{build}-{set_name}.log"
    cmd = shlex.split(command) + [f"+test={test_name(set_name)}"]
    with log.open("w") as out:
        status = subprocess.run(cmd, stdout=out, stderr=subprocess.STDOUT).returncode
    return build, set_name, status, log


# every figure of one run, or Missing with the reason
def figures(build, set_name, log):
    text = log.read_text(errors="replace")
    found = {}
    for line in FIGURE_RE.findall(text):
        fields = dict(item.split("=", 1) for item in line.split())
        if fields.get("set") != set_name:
            raise Missing(f"{build} on {set_name} printed a figure of set {fields.get('set')} ({log})")
        paths, lanes = BUILDS[build]
        if fields.get("paths") != paths or (lanes and fields.get("lanes") != lanes):
            raise Missing(f"{build} on {set_name} ran with PATHS {fields.get('paths')} and LANES {fields.get('lanes')}, "
                          f"not PATHS {paths}{' and LANES ' + lanes if lanes else ''} ({log})")
        found[fields["figure"]] = fields
    lost = [f for f in NEEDED if f not in found]
    if lost:
        raise Missing(f"{build} on {set_name} printed no {', '.join(lost)} figure ({log})")
    return found


def share(part, whole):
    return int(part) / int(whole)


# the rows of one set: (text, met or None for a reported figure)
def compare(set_name, one, two, note=""):
    rows = []
    lanes = two["first_loop"]["lanes"]
    label = f"{set_name} (LANES {lanes}){note}"
    for figure, target in RATIO_TARGETS:
        a, b = int(one[figure]["cycles"]), int(two[figure]["cycles"])
        ratio = b / a
        rows.append((f"{label} {figure}: {b} of {a} cycles, {100 * ratio:.1f}% (target at most {100 * target:.0f}%)",
                     ratio <= target))
    a, b = int(one["sign"]["cycles"]), int(two["sign"]["cycles"])
    rows.append((f"{label} sign: {b} of {a} cycles, {100 * b / a:.1f}%", None))
    for loop in LOOPS:
        w = two[loop]
        busy0 = share(w["core0_busy"], w["cycles"])
        rows.append((f"{label} {loop}: core 0 busy {100 * busy0:.1f}% (target at least {100 * BUSY_TARGET:.0f}%)",
                     busy0 >= BUSY_TARGET))
        rows.append((f"{label} {loop}: core 1 busy {100 * share(w['core1_busy'], w['cycles']):.1f}%, "
                     f"one-path SHAKE busy {100 * share(one[loop]['core0_busy'], one[loop]['cycles']):.1f}%", None))
    v = two["verify"]
    rows.append((f"{label} verify: core 0 busy {100 * share(v['core0_busy'], v['cycles']):.1f}%, "
                 f"core 1 busy {100 * share(v['core1_busy'], v['cycles']):.1f}%", None))
    return rows


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--one", required=True, help="the one-path harness and its plusargs")
    ap.add_argument("--two", required=True, help="the two-path harness and its plusargs")
    ap.add_argument("--two-wide", required=True, help="the two-path harness with LANES = 16 and its plusargs")
    ap.add_argument("--sets", nargs="+", default=["large-r", "large-g"])
    ap.add_argument("--wide-set", default="large-g", help="the set that may be measured with LANES = 16")
    ap.add_argument("--jobs", type=int, default=2)
    ap.add_argument("--logs", type=pathlib.Path, required=True)
    args = ap.parse_args()
    args.logs.mkdir(parents=True, exist_ok=True)

    commands = {"one": args.one, "two": args.two, "two-wide": args.two_wide}
    results = {}
    problems = []
    broken = set()

    def collect(runs):
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(args.jobs, 1)) as pool:
            for build, set_name, status, log in pool.map(lambda r: run(r[0], commands[r[0]], r[1], args.logs), runs):
                # the rows of a run that failed its own checks are printed, marked, and fail the step
                if status != 0:
                    problems.append(f"FAILED {build} on {set_name} exited with {status} ({log})")
                    broken.add((build, set_name))
                try:
                    results[(build, set_name)] = figures(build, set_name, log)
                except Missing as m:
                    problems.append(f"MISSING {m}")

    def marked(set_name, build):
        return " (failed run)" if ("one", set_name) in broken or (build, set_name) in broken else ""

    # both builds on every set, the longest first
    collect([(b, s) for s in args.sets for b in ("one", "two")])

    rows = {}
    for s in args.sets:
        if ("one", s) in results and ("two", s) in results:
            rows[s] = compare(s, results[("one", s)], results[("two", s)], marked(s, "two"))

    # LANES = 16 only where LANES = 8 misses a target on the set the
    # architecture names; the set then stands on the wider build's figures
    wide = args.wide_set
    if wide in rows and any(met is False for _, met in rows[wide]):
        for text, met in rows[wide]:
            print(f"{text}{'' if met is None else ' met' if met else ' MISSED'}")
        print(f"{wide} misses a target with LANES = 8, so it is measured again with LANES = 16")
        collect([("two-wide", wide)])
        if ("two-wide", wide) in results:
            rows[wide] = compare(wide, results[("one", wide)], results[("two-wide", wide)], marked(wide, "two-wide"))
        else:
            del rows[wide]

    missed = 0
    report = []
    for s in args.sets:
        for text, met in rows.get(s, []):
            report.append(f"{text}{'' if met is None else ' met' if met else ' MISSED'}")
            missed += met is False
    report += problems
    complete = all(s in rows for s in args.sets) and not problems
    report.append(f"paths figures: {missed} targets missed, {'every figure measured' if complete else 'runs failed or figures missing'}")
    print("\n".join(report))
    (args.logs / "figures.txt").write_text("\n".join(report) + "\n")
    return 0 if complete and missed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
