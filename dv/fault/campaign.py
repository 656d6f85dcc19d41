#!/usr/bin/env python3
import argparse
import collections
import concurrent.futures
import itertools
import pathlib
import random
import re
import subprocess
import sys

TARGET = 0.995
UPSET_RE = re.compile(r"^UPSET .* outcome=(\S+) class=(handled|escape)$", re.M)


BASE = ["+seed=1", "+verilator+rand+reset+2", "+verilator+seed+1"]

# Keccak targets of each core; core 1 exists only in a two-path build
CORE_SCOPES = ["cel_top_tb.u_dut.u_shake.", "cel_top_tb.u_dut.g_path1.u_shake1."]


def run(sim, plusargs, timeout):
    return run_test(sim, "fault_upset", plusargs, timeout)


def run_test(sim, test, plusargs, timeout):
    cmd = [sim, f"+test={test}"] + BASE + plusargs
    try:
        proc = subprocess.run(cmd, capture_output=True, text=True, timeout=timeout)
        return proc.stdout + proc.stderr
    except subprocess.TimeoutExpired:
        return "wall-clock limit reached\n"


def golden(sim, common, timeout):
    text = run(sim, common + ["+target=none"], timeout)
    m = re.search(r"^GOLDEN job=\S+ cycles=(\d+) outcome=ok$", text, re.M)
    if not m or not re.search(r"0 errors: PASS", text):
        sys.exit("the run without an upset did not end ok:\n" + text[-2000:])
    groups = collections.OrderedDict((g, []) for g in ("keccak", "matrix", "tree", "seq"))
    for line in text.splitlines():
        f = line.split()
        if f and f[0] == "TARGET":
            group, name, words, width = f[1], f[2], int(f[3]), int(f[4])
            for w in range(max(words, 1)):
                groups[group].append((name, w if words else -1, width))
        elif f and f[0] == "WORD":
            groups[f[1]].append((f[2], int(f[3]), int(f[4])))
    return int(m.group(1)), groups


# Core 1's Keccak targets are core 0's, found again below core 1's scope in the
# simulator's hierarchy, so both cores are drawn from the same kinds of flops.
def second_core(sim, groups, timeout):
    scope = CORE_SCOPES[1].rstrip(".")
    text = run_test(sim, "fault_list", [f"+scope={scope}"], timeout)
    if not re.search(r"0 errors: PASS", text):
        sys.exit(f"no flops listed below {scope}:\n" + text[-2000:])
    listed = {}
    for m in re.finditer(r"^(\S+) words (\d+) width (\d+)$", text, re.M):
        listed[m.group(1)] = (int(m.group(2)), int(m.group(3)))
    core0 = groups["keccak"]
    core1 = []
    for name, word, width in core0:
        if not name.startswith(CORE_SCOPES[0]):
            sys.exit(f"Keccak target {name} is not below {CORE_SCOPES[0]}")
        twin = CORE_SCOPES[1] + name[len(CORE_SCOPES[0]):]
        words, twin_width = listed.get(twin, (None, None))
        if twin_width != width or (word >= 0 and word >= words):
            sys.exit(f"core 1 has no target {twin} of width {width} to match {name}")
        core1.append((twin, word, width))
    if not core1:
        sys.exit("the Keccak group of core 0 is empty")
    groups["keccak"] = core0 + core1


def core_of(name):
    return 1 if name.startswith(CORE_SCOPES[1]) else 0


# The job's own ending decides; "+ring-..." marks a next job that failed after it.
def classed(outcome):
    return outcome, "handled" if outcome.split("+")[0] in ("ok", "fault") else "escape"


# no result line is an escape too: a crash or a wall-clock limit proves nothing
def result(text):
    m = UPSET_RE.search(text)
    return classed(m.group(1)) if m else ("no-result", "escape")


# One simulator run forks a child at each upset's cycle (fault_batch) and
# names each child it reaps; the child's log holds its result line.
def batch(sim, common, todo, jobs, timeout, logs):
    if not todo:
        return
    logs.mkdir(parents=True, exist_ok=True)
    for old in logs.glob("*.log"):
        old.unlink()
    rows = logs / "upsets.txt"
    rows.write_text("".join(f"{k} {u[1]} {u[2]} {u[3]} {u[4]}\n" for k, u in enumerate(todo)))
    cmd = [sim, "+test=fault_batch"] + BASE + common + [f"+upsets={rows}", f"+logs={logs}", f"+jobs={jobs}",
                                                        f"+wall={timeout}"]
    seen = set()
    tail = []
    with subprocess.Popen(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True) as proc:
        for line in proc.stdout:
            tail = (tail + [line])[-40:]
            f = line.split()
            if len(f) == 2 and f[0] in ("DONE", "MISSED") and f[1].isdigit():
                k = int(f[1])
                seen.add(k)
                log = logs / f"{k}.log"
                yield todo[k], result(log.read_text(errors="replace") if log.exists() else "")
    # the parent must end its own run like the golden run, or no child result is trusted
    if proc.returncode != 0 or not any(re.match(r"BATCH .* outcome=ok$", t) for t in tail):
        sys.exit("the batch run failed:\n" + "".join(tail))
    for k, upset in enumerate(todo):
        if k not in seen:
            yield upset, ("no-result", "escape")


# Groups take equal shares in turn; inside a group every bit is equally likely.
def draw(groups, cycles, count, seed):
    rng = random.Random(seed)
    used = [g for g, targets in groups.items() if targets]
    upsets = []
    for k in range(count):
        group = used[k % len(used)]
        targets = groups[group]
        total = sum(width for _, _, width in targets)
        pick = rng.randrange(total)
        for name, word, width in targets:
            if pick < width:
                break
            pick -= width
        upsets.append((group, name, word, pick, rng.randrange(cycles)))
    return used, upsets


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--sim", required=True)
    ap.add_argument("--job", default="sign")
    ap.add_argument("--set", default="tiny-r-t128")
    ap.add_argument("--sig", default="valid")
    ap.add_argument("--count", type=int, default=2000)
    ap.add_argument("--first", type=int, default=0, help="run only the first N upsets of the draw")
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--jobs", type=int, default=8)
    ap.add_argument("--timeout", type=int, default=900)
    ap.add_argument("--out", type=pathlib.Path)
    ap.add_argument("--resume", action="store_true")
    ap.add_argument("--fresh", action="store_true", help="one process per upset instead of forks of one run")
    ap.add_argument("--logs", type=pathlib.Path, help="folder for the logs of a batch's children")
    ap.add_argument("--chunk", type=int, default=50, help="upsets forked from one run")
    ap.add_argument("--paths", type=int, choices=(1, 2), default=1,
                    help="CROSS-ID paths of the harness; with 2 the Keccak group covers both cores")
    args = ap.parse_args()

    common = [f"+job={args.job}", f"+set={args.set}", f"+sig={args.sig}"]
    cycles, groups = golden(args.sim, common, args.timeout)
    if args.paths == 2:
        second_core(args.sim, groups, args.timeout)
    used, upsets = draw(groups, cycles, args.count, args.seed)
    if args.first:
        upsets = upsets[: args.first]
    print(f"job {args.job} on {args.set}, {args.paths} path{'s' if args.paths > 1 else ''}, {cycles} cycles; "
          f"groups {', '.join(used)}; {len(upsets)} upsets of a draw of {args.count} from seed {args.seed}",
          flush=True)
    if args.paths == 2:
        bits = [sum(w for n, _, w in groups["keccak"] if core_of(n) == c) for c in (0, 1)]
        print(f"Keccak group: {bits[0]} bits of core 0, {bits[1]} bits of core 1", flush=True)

    def one(upset):
        group, name, word, bit, cycle = upset
        text = run(args.sim, common + [f"+target={name}", f"+word={word}", f"+bit={bit}", f"+cycle={cycle}"],
                   args.timeout)
        return upset, result(text)

    # results go to the CSV as they come, and --resume keeps the rows of an earlier run of the same draw
    done = {}
    if args.out and args.resume and args.out.exists():
        for row in args.out.read_text().splitlines()[1:]:
            group, name, word, bit, cycle, outcome, cls = row.split(",")
            done[(group, name, int(word), int(bit), int(cycle))] = classed(outcome)
    results = [(u, done[u]) for u in upsets if u in done]
    todo = [u for u in upsets if u not in done]
    out = None
    if args.out:
        args.out.parent.mkdir(parents=True, exist_ok=True)
        out = args.out.open("w")
        out.write("group,target,word,bit,cycle,outcome,class\n")
        for (group, name, word, bit, cycle), (outcome, cls) in results:
            out.write(f"{group},{name},{word},{bit},{cycle},{outcome},{cls}\n")
        out.flush()
    if args.fresh:
        finished = concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs).map(one, todo)
    else:
        logs = args.logs or (args.out.with_suffix(".logs") if args.out else None)
        if not logs:
            sys.exit("a batch run needs --logs or --out for the logs of its children")
        # chunks in draw order, so a campaign stopped early has run a plain prefix of the draw
        finished = itertools.chain.from_iterable(
            batch(args.sim, common, todo[k:k + args.chunk], args.jobs, args.timeout, logs / str(k // args.chunk))
            for k in range(0, len(todo), args.chunk))
    for n, (upset, res) in enumerate(finished, 1):
        results.append((upset, res))
        if out:
            group, name, word, bit, cycle = upset
            out.write(f"{group},{name},{word},{bit},{cycle},{res[0]},{res[1]}\n")
            out.flush()
        if res[1] != "handled":
            print(f"escape: {res[0]} target={upset[1]} word={upset[2]} bit={upset[3]} cycle={upset[4]}", flush=True)
        if n % 100 == 0:
            print(f"{len(results)} runs done", flush=True)
    if out:
        out.close()

    table = collections.Counter((u[0], r[0]) for u, r in results)
    print(f"{'group':8s} {'outcome':32s} runs")
    for (group, outcome), n in sorted(table.items()):
        print(f"{group:8s} {outcome:32s} {n}")
    if args.paths == 2:
        for core in (0, 1):
            mine = [r for u, r in results if u[0] == "keccak" and core_of(u[1]) == core]
            by_class = collections.Counter(r[0].split("+")[0] if r[1] == "handled" else "escape" for r in mine)
            print(f"keccak core {core}: {len(mine)} upsets, ok {by_class['ok']} / fault {by_class['fault']} / "
                  f"escape {by_class['escape']}")
    escapes = [(u, r) for u, r in results if r[1] != "handled"]
    for (group, name, word, bit, cycle), (outcome, _) in escapes:
        where = name + (f"[{word}]" if word >= 0 else "")
        print(f"ESCAPE {outcome} target={name} word={word} bit={bit} cycle={cycle} ({group}: {where})")
    for (group, name, word, bit, cycle), (outcome, _) in results:
        if "+" in outcome:
            print(f"NEXT JOB FAILED {outcome} target={name} word={word} bit={bit} cycle={cycle}")
    handled = len(results) - len(escapes)
    share = handled / len(results) if results else 0.0
    print(f"handled {handled} of {len(results)} upsets: {100 * share:.2f}% (target {100 * TARGET:.1f}%)")
    # a slice passes only with no escape; the whole campaign against the target
    if args.first:
        return 0 if not escapes else 1
    return 0 if share >= TARGET else 1


if __name__ == "__main__":
    sys.exit(main())
